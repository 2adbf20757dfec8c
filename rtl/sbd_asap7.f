+define+SBD_ASAP7_MACROS
-f rtl/sbd.f
