// irq against IRQ_STATUS and IRQ_ENABLE as seen on the APB port
module sbd_irq_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  localparam logic [15:0] IRQ_STATUS = 16'h0008;
  localparam logic [15:0] IRQ_ENABLE = 16'h000C;
  localparam logic [31:0] IRQ_BITS = 32'h001F_FFFF;

  logic        setup;
  logic        access;
  logic [15:0] word_addr;
  logic [31:0] enable;
  logic [31:0] enable_at_setup;
  logic        irq_at_setup;

  assign setup = psel && !penable;
  assign access = psel && penable && pready;
  assign word_addr = {paddr[15:2], 2'b00};

  // Enable as software wrote it, in force from the cycle after the write
  always_ff @(posedge clk) begin
    if (!rst_n) enable <= '0;
    else if (access && pwrite && !pslverr && word_addr == IRQ_ENABLE)
      enable <= pwdata & IRQ_BITS;
  end

  // Status is read in the setup phase, so irq and enable are taken there too
  always_ff @(posedge clk) begin
    if (setup && !pwrite && word_addr == IRQ_STATUS) begin
      irq_at_setup    <= irq;
      enable_at_setup <= enable;
    end
  end

  a_irq_is_status_and_enable :
  assert property (@(posedge clk) rst_n && access && !pwrite && !pslverr &&
      word_addr == IRQ_STATUS |-> irq_at_setup == |(prdata & enable_at_setup))
  else $error("irq %0d with IRQ_STATUS %h and IRQ_ENABLE %h", irq_at_setup, prdata,
              enable_at_setup);

  a_status_bits :
  assert property (@(posedge clk) rst_n && access && !pwrite && !pslverr &&
      word_addr == IRQ_STATUS |-> (prdata & ~IRQ_BITS) == '0)
  else $error("IRQ_STATUS %h has bits outside the sources", prdata);

  a_enable_read :
  assert property (@(posedge clk) rst_n && access && !pwrite && !pslverr &&
      word_addr == IRQ_ENABLE |-> prdata == enable)
  else $error("IRQ_ENABLE reads %h, written %h", prdata, enable);

  a_no_irq_disabled :
  assert property (@(posedge clk) rst_n && enable == '0 |-> !irq)
  else $error("irq high with IRQ_ENABLE zero");

  c_irq_read_high :
  cover property (@(posedge clk) rst_n && access && !pwrite && word_addr == IRQ_STATUS &&
      irq_at_setup);

endmodule

bind sbd_dpd sbd_irq_checker u_irq_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .prdata (s_apb_prdata),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr),
    .irq    (irq)
);
