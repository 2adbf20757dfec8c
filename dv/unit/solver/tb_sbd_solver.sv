// Unit bench of sbd_solver: plays the correlation engine from a stimulus file and logs the results
module tb_sbd_solver;

  localparam real HALF_PERIOD = 1.526;
  localparam int N = 24;
  localparam int ACC_WORDS = 512;
  localparam int MAX_CYCLES = 100000;
  localparam int CORR_CYCLES = 360;
  localparam int RESULT_BASE = 384;
  localparam int FIELD_W = 96;
  localparam int V_W = 35;
  localparam int COEF_BUS_W = 864;
  localparam int ENTRIES = N * (N + 1) / 2;

  logic                  clk;
  logic                  rst_n = 1'b0;
  logic                  start = 1'b0;
  logic [           7:0] loading;
  logic [           7:0] refine_loading;
  logic [          15:0] mu;
  logic [           4:0] refine_steps;
  logic [          31:0] refine_thresh;
  logic [COEF_BUS_W-1:0] coef;
  logic [COEF_BUS_W-1:0] coef_pending;
  logic                  busy;
  logic                  done;
  logic                  pivot_fail;
  logic [          15:0] unrefined_err;
  logic                  acc_rd_en;
  logic [           8:0] acc_rd_addr;
  logic [         191:0] acc_rd_data;
  logic                  corr_start;
  logic [           1:0] corr_op;
  logic                  corr_done = 1'b0;
  logic [           4:0] vec_addr = 5'd0;
  logic [          69:0] vec_data;
  logic [           5:0] vec_frac;
  logic [           5:0] sol_rd_addr = 6'd0;
  logic [          63:0] sol_rd_data;

  logic [         191:0] acc_mem               [ACC_WORDS];

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  sbd_solver u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .loading      (loading),
      .refine_loading(refine_loading),
      .mu           (mu),
      .refine_steps (refine_steps),
      .refine_thresh(refine_thresh),
      .coef         (coef),
      .coef_pending (coef_pending),
      .busy         (busy),
      .done         (done),
      .pivot_fail   (pivot_fail),
      .unrefined_err(unrefined_err),
      .acc_rd_en    (acc_rd_en),
      .acc_rd_addr  (acc_rd_addr),
      .acc_rd_data  (acc_rd_data),
      .corr_start   (corr_start),
      .corr_op      (corr_op),
      .corr_done    (corr_done),
      .vec_addr     (vec_addr),
      .vec_data     (vec_data),
      .vec_frac     (vec_frac),
      .sol_rd_addr  (sol_rd_addr),
      .sol_rd_data  (sol_rd_data)
  );

  bind sbd_solver sbd_solver_checker u_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .busy      (busy),
      .done      (done),
      .pivot_fail(pivot_fail),
      .corr_start(corr_start),
      .corr_op   (corr_op),
      .corr_done (corr_done),
      .acc_rd_en (acc_rd_en),
      .ram_wr_en (ram_wr_en)
  );

  // Correlator readback, data in the next cycle
  always @(posedge clk) begin
    if (acc_rd_en) begin
      acc_rd_data <= acc_mem[acc_rd_addr];
    end
  end

  int out_fd;
  int case_num;
  int corr_requests;

  // Loaded correlator results as the length pass scales them, for the exact check
  localparam int S_LOADED = 5;
  localparam logic [2:0] P_LEN = 3'd1;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_refine.u_pass.u_core.valid_reg[S_LOADED] &&
        u_dut.u_refine.u_pass.u_core.pass_reg[S_LOADED] == P_LEN) begin
      $fwrite(out_fd, "L %0d %0d %0d %028h %028h\n", case_num, corr_requests,
              u_dut.u_refine.u_pass.u_core.index_reg[S_LOADED],
              u_dut.u_refine.u_pass.u_scale.loaded_q, u_dut.u_refine.u_pass.u_scale.loaded_i);
    end
  end

  // The vector file's operand port is read in the issue cycle, so the words
  // must not change between issue and operand stage: no file write in an
  // issue cycle that reads the file, and the same block exponent in both
  localparam logic [2:0] A_VEC = 3'd2;
  localparam logic [2:0] A_MU_HIGH = 3'd5;
  localparam logic [2:0] A_MU_LOW = 3'd6;
  localparam logic [2:0] B_VEC = 3'd3;
  localparam logic [2:0] K_SUM = 3'd3;

  wire vec_issue = u_dut.u_ctrl.issue_valid &&
      (u_dut.u_ctrl.issue_a_sel inside {A_VEC, A_MU_HIGH, A_MU_LOW} || u_dut.u_ctrl.issue_b_sel == B_VEC
       || u_dut.u_ctrl.issue_first && u_dut.u_ctrl.issue_tag[16-:3] == K_SUM);
  logic vec_issue_reg = 1'b0;
  logic [8:0] block_issue_reg;
  int vec_issues;
  int vec_hazards;

  always @(posedge clk) begin
    if (vec_issue_reg && u_dut.u_vec.block != block_issue_reg) vec_hazards++;
    if (rst_n && vec_issue && (u_dut.u_vec.load_wr_en || u_dut.u_vec.result_wr_en)) vec_hazards++;
    if (rst_n && vec_issue) vec_issues++;
    vec_issue_reg   <= rst_n && vec_issue;
    block_issue_reg <= u_dut.u_vec.block;
  end

  // A_ij of the Hermitian matrix from the upper triangle
  function automatic void entry(input int row, input int col, output logic signed [191:0] re,
                                output logic signed [191:0] im);
    int a;
    logic [191:0] word;
    if (row <= col) begin
      a = row * N - row * (row - 1) / 2 + (col - row);
    end else begin
      a = col * N - col * (col - 1) / 2 + (row - col);
    end
    word = acc_mem[a];
    re = 192'($signed(word[FIELD_W-1:0]));
    im = 192'($signed(word[2*FIELD_W-1:FIELD_W]));
    if (row > col) begin
      im = -im;
    end
  endfunction

  // Correlator RESIDUAL (r = b 2^F - A V) and PRODUCT (q = A V), exact, results at 384..407
  initial begin
    logic signed [191:0] v_re[N];
    logic signed [191:0] v_im[N];
    logic signed [191:0] r_re;
    logic signed [191:0] r_im;
    logic signed [191:0] a_re;
    logic signed [191:0] a_im;
    logic [1:0] op;
    int frac;
    forever begin
      @(posedge clk);
      if (rst_n && corr_start) begin
        corr_requests++;
        op = corr_op;
        #0.1;
        frac = vec_frac;
        // The vector port is registered: entry j is addressed from the start
        // cycle on, one a cycle, and read after the next edge while the
        // address already points elsewhere
        for (int j = 0; j < N; j++) begin
          vec_addr <= 5'(j);
          @(posedge clk);
          vec_addr <= 5'($urandom_range(0, N - 1));
          #0.1;
          $fwrite(out_fd, "V %0d %0d %0d %0d %0d %018h\n", case_num, corr_requests, op, frac,
                  j, vec_data);
          v_re[j] = 192'($signed(vec_data[V_W-1:0]));
          v_im[j] = 192'($signed(vec_data[2*V_W-1:V_W]));
        end
        for (int i = 0; i < N; i++) begin
          r_re = '0;
          r_im = '0;
          if (op == 2'd2) begin
            r_re = 192'($signed(acc_mem[ENTRIES+i][FIELD_W-1:0])) <<< frac;
            r_im = 192'($signed(acc_mem[ENTRIES+i][2*FIELD_W-1:FIELD_W])) <<< frac;
          end
          for (int j = 0; j < N; j++) begin
            entry(i, j, a_re, a_im);
            if (op == 2'd2) begin
              r_re = r_re - (a_re * v_re[j] - a_im * v_im[j]);
              r_im = r_im - (a_re * v_im[j] + a_im * v_re[j]);
            end else begin
              r_re = r_re + (a_re * v_re[j] - a_im * v_im[j]);
              r_im = r_im + (a_re * v_im[j] + a_im * v_re[j]);
            end
          end
          acc_mem[RESULT_BASE+i] = {r_im[FIELD_W-1:0], r_re[FIELD_W-1:0]};
        end
        repeat (CORR_CYCLES - N) @(posedge clk);
        corr_done <= 1'b1;
        @(posedge clk);
        corr_done <= 1'b0;
      end
    end
  end

  initial begin
    string stim_path;
    string out_path;
    int stim_fd;
    int fields;
    int cases;
    int load_value;
    int refined_value;
    int mu_value;
    int steps_value;
    longint thresh_value;
    int cycles;
    logic [191:0] word;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "usage: +stim=FILE +out=FILE");
    end
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open %s or %s", stim_path, out_path);
    end

    fields = $fscanf(stim_fd, "%d\n", cases);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (case_num = 0; case_num < cases; case_num++) begin
      fields = $fscanf(stim_fd, "%d %d %d %d %d\n", load_value, refined_value, mu_value, steps_value,
                       thresh_value);
      fields = $fscanf(stim_fd, "%h\n", coef);
      for (int a = 0; a < ACC_WORDS; a++) begin
        acc_mem[a] = '0;
      end
      for (int a = 0; a < 324; a++) begin
        fields = $fscanf(stim_fd, "%h\n", word);
        acc_mem[a] = word;
      end
      loading      <= 8'(load_value);
      refine_loading <= 8'(refined_value);
      mu           <= 16'(mu_value);
      refine_steps <= 5'(steps_value);
      refine_thresh <= 32'(thresh_value);
      corr_requests = 0;
      vec_issues = 0;
      vec_hazards = 0;
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      cycles = 1;
      while (!done && cycles < MAX_CYCLES) begin
        @(posedge clk);
        cycles++;
      end
      if (!done) begin
        $fwrite(out_fd, "T %0d\n", case_num);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        continue;
      end
      $fwrite(out_fd, "D %0d %0d %0d %0d %0d\n", case_num, cycles, pivot_fail, corr_requests,
              unrefined_err);
      $fwrite(out_fd, "O %0d %0d %0d\n", case_num, vec_issues, vec_hazards);
      // Registered readback, data the cycle after the address
      for (int a = 0; a < 64; a++) begin
        sol_rd_addr <= 6'(a);
        @(posedge clk);
        #0.1;
        $fwrite(out_fd, "S %0d %0d %016h\n", case_num, a, sol_rd_data);
      end
      $fwrite(out_fd, "C %0d %0216h\n", case_num, coef_pending);
      repeat (4) @(posedge clk);
    end
    $fclose(out_fd);
    $finish;
  end

endmodule
