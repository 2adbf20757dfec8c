// Four PAs and the observation receiver driven from a stimulus file, for the model comparison
module tb_pa_bench;
  timeunit 1ns; timeprecision 1ps;

  localparam int RESET_CYCLES = 3;

  logic        clk;
  logic        rst_n = 1'b0;
  logic [95:0] dac_data   [4];
  logic [ 3:0] dac_valid;
  logic [ 1:0] obs_sel;
  real         pa_i       [4][3];
  real         pa_q       [4][3];
  logic [ 3:0] pa_valid;
  logic [95:0] obs_tdata;
  logic        obs_tvalid;

  initial begin
    clk = 1'b0;
    forever #1.526ns clk = ~clk;
  end

  for (genvar chain = 0; chain < 4; chain++) begin : g_pa
    tb_pa pa (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_data  (dac_data[chain]),
        .in_valid (dac_valid[chain]),
        .out_i    (pa_i[chain]),
        .out_q    (pa_q[chain]),
        .out_valid(pa_valid[chain])
    );
  end

  tb_orx orx (
      .clk     (clk),
      .rst_n   (rst_n),
      .pa_i    (pa_i),
      .pa_q    (pa_q),
      .pa_valid(pa_valid),
      .sel     (obs_sel),
      .tdata   (obs_tdata),
      .tvalid  (obs_tvalid)
  );

  // One stimulus line per cycle: sel, valid, then the beats of chains 0 to 3
  initial begin
    string stim_path, out_path;
    int stim, out, fields;
    logic [95:0] beat[4];
    logic [3:0] valid;
    logic [1:0] sel;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_pa_bench: +stim= missing");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "tb_pa_bench: +out= missing");
    stim = $fopen(stim_path, "r");
    out = $fopen(out_path, "w");
    if (stim == 0 || out == 0) $fatal(1, "tb_pa_bench: cannot open the files");

    for (int chain = 0; chain < 4; chain++) dac_data[chain] = '0;
    dac_valid = '0;
    obs_sel = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2ns rst_n = 1'b1;

    // Drive after each edge, record the outputs just before the next one
    forever begin
      fields = $fscanf(stim, "%h %h %h %h %h %h\n", sel, valid, beat[0], beat[1], beat[2], beat[3]);
      if (fields != 6) begin
        sel = '0;
        valid = '0;
        for (int chain = 0; chain < 4; chain++) beat[chain] = '0;
      end
      obs_sel = sel;
      dac_valid = valid;
      for (int chain = 0; chain < 4; chain++) dac_data[chain] = beat[chain];
      @(posedge clk);
      #0.2ns;
      for (int chain = 0; chain < 4; chain++)
        for (int lane = 0; lane < 3; lane++)
          $fwrite(out, "%h %h ", $realtobits(pa_i[chain][lane]), $realtobits(pa_q[chain][lane]));
      $fwrite(out, "%h %h %h\n", pa_valid, obs_tvalid, obs_tdata);
      if (fields != 6 && $feof(stim)) break;
    end
    $fclose(out);
    $finish;
  end

endmodule
