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

  logic        complete;
  logic [15:0] word_addr;
  logic [31:0] enable;
  logic [31:0] enable_before;
  logic        irq_before;
  logic        rst_n_before;

  assign complete = psel && penable && pready;
  assign word_addr = {paddr[15:2], 2'b00};

  // Enable as software wrote it, in force from the cycle after the write
  always_ff @(posedge clk) begin
    if (!rst_n) enable <= '0;
    else if (complete && pwrite && !pslverr && word_addr == IRQ_ENABLE)
      enable <= pwdata & IRQ_BITS;
  end

  // A read is taken in the cycle before it completes, its setup phase or its
  // wait state, which may be a reset cycle
  always_ff @(posedge clk) begin
    irq_before    <= irq;
    enable_before <= enable;
    rst_n_before  <= rst_n;
  end

  // irq is held low in reset, so a status taken there is not compared with it
  a_irq_is_status_and_enable :
  assert property (@(posedge clk) rst_n && rst_n_before && complete && !pwrite && !pslverr &&
      word_addr == IRQ_STATUS |-> irq_before == |(prdata & enable_before))
  else $error("irq %0d with IRQ_STATUS %h and IRQ_ENABLE %h", irq_before, prdata, enable_before);

  a_status_bits :
  assert property (@(posedge clk) rst_n && complete && !pwrite && !pslverr &&
      word_addr == IRQ_STATUS |-> (prdata & ~IRQ_BITS) == '0)
  else $error("IRQ_STATUS %h has bits outside the sources", prdata);

  a_enable_read :
  assert property (@(posedge clk) rst_n && complete && !pwrite && !pslverr &&
      word_addr == IRQ_ENABLE |-> prdata == enable_before)
  else $error("IRQ_ENABLE reads %h, written %h", prdata, enable_before);

  a_no_irq_disabled :
  assert property (@(posedge clk) rst_n && enable == '0 |-> !irq)
  else $error("irq high with IRQ_ENABLE zero");

  c_irq_read_high :
  cover property (@(posedge clk) rst_n && complete && !pwrite && word_addr == IRQ_STATUS &&
      irq_before);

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
