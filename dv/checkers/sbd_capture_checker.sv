// Capture window, pulse and pair-stream rules of sbd_capture
module sbd_capture_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [11:0] beats,
    input logic        busy,
    input logic        z_ram_en,
    input logic        z_ram_we,
    input logic        y_ram_en,
    input logic        y_ram_we,
    input logic        cap_done,
    input logic        align_done,
    input logic        rd_start,
    input logic [12:0] rd_count,
    input logic        m_pair_valid,
    input logic        m_pair_ready,
    input logic [31:0] m_pair_z,
    input logic [35:0] m_pair_y,
    input logic        m_pair_last
);

  // Capture window from an accepted start to cap_done
  logic window;
  logic [12:0] writes;
  logic [11:0] window_beats;

  wire z_write = z_ram_en && z_ram_we;
  wire y_write = y_ram_en && y_ram_we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window <= 1'b0;
      writes <= '0;
      window_beats <= '0;
    end else if (start && !busy && (beats != 0)) begin
      window <= 1'b1;
      writes <= '0;
      window_beats <= beats;
    end else begin
      if (cap_done) window <= 1'b0;
      if (z_write) writes <= writes + 1'b1;
    end
  end

  // Pair count of the read in progress
  logic reading;
  logic [12:0] pairs;
  logic [12:0] expected;

  wire pop = m_pair_valid && m_pair_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading  <= 1'b0;
      pairs    <= '0;
      expected <= '0;
    end else if (rd_start && !busy && (rd_count != 0)) begin
      reading  <= 1'b1;
      pairs    <= '0;
      expected <= rd_count;
    end else if (pop) begin
      pairs <= pairs + 1'b1;
      if (m_pair_last) reading <= 1'b0;
    end
  end

  a_write_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) (z_write || y_write) |-> window)
  else $error("buffer write outside a capture");

  a_write_both :
  assert property (@(posedge clk) disable iff (!rst_n) z_write == y_write)
  else $error("z and y words written in different cycles");

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |-> (writes == {1'b0, window_beats}))
  else $error("capture wrote %0d words for %0d beats", writes, window_beats);

  a_cap_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |=> !cap_done)
  else $error("cap_done longer than one cycle");

  a_align_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) align_done |=> !align_done)
  else $error("align_done longer than one cycle");

  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_pair_valid && !m_pair_ready) |=> (m_pair_valid && $stable(
      m_pair_z
  ) && $stable(
      m_pair_y
  ) && $stable(
      m_pair_last
  )))
  else $error("pair changed while not ready");

  a_pair_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_pair_valid |-> reading)
  else $error("pair outside a read");

  a_pair_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> (m_pair_last == (pairs + 1'b1 == expected)))
  else $error("last on pair %0d of %0d", pairs + 1, expected);

endmodule
