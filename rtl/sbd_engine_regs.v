`include "sbd_defs.vh"
`include "sbd_regs.vh"

// Registers of the adaptation engine and the chain gain limits, behind the
// APB slave of sbd_regs. Reads are combinational and taken in the setup
// phase, and writes and MEM_DATA steps happen at the access edge. MEM_DATA
// reads of the buffer and accumulator RAMs and of the registered solver
// solution come from a read issued every idle cycle at the word address of
// the next cycle, and a read whose RAM cycle fell while the engine was busy
// is refused.
module sbd_engine_regs (
    input wire clk,
    input wire rst_n,
    input wire [`SBD_APB_ADDR_W-1:0] setup_addr,
    input wire [`SBD_APB_DATA_W-1:0] setup_wdata,
    output wire hit,
    output wire [`SBD_APB_DATA_W-1:0] rdata,
    input wire [`SBD_APB_ADDR_W-1:0] access_addr,
    input wire [`SBD_APB_DATA_W-1:0] access_wdata,
    input wire access_write,
    output wire err,
    input wire wr_en,
    input wire rd_en,
    output wire [`SBD_SEQ_MODE_W-1:0] mode,
    output wire [`SBD_CHAIN_SEL_W-1:0] seq_chain,
    output wire [`SBD_CHAINS-1:0] mask,
    output wire [`SBD_SEQ_ROT_W-1:0] lane_rot,
    output wire cmd_start,
    output wire cmd_stop,
    output wire cmd_init,
    output wire [15:0] settle,
    output wire [`SBD_RETRY_TRIES_W-1:0] tries,
    output wire [`SBD_RETRY_HOLDOFF_W-1:0] holdoff,
    output wire [15:0] clip_max,
    output wire [31:0] low_power,
    output wire [7:0] align_ratio,
    output wire [7:0] loading,
    output wire [7:0] refine_loading,
    output wire [15:0] mu,
    output wire [4:0] refine_steps,
    output wire [31:0] refine_thresh,
    output wire [15:0] verify_margin,
    output wire [8:0] commit_lead,
    output wire [`SBD_STEADY_RHO_W-1:0] steady_rho,
    output wire [`SBD_CHAINS*`SBD_GAIN_LIMIT_W-1:0] gain_limit,
    input wire [`SBD_SEQ_STEP_W-1:0] step,
    input wire [`SBD_CHAIN_SEL_W-1:0] status_chain,
    input wire busy,
    input wire stop_pending,
    input wire [`SBD_CHAINS-1:0] skipped,
    input wire [31:0] iter_cycles,
    input wire [`SBD_CHAINS-1:0] owned,
    input wire discard_event,
    input wire [2:0] discard_reason,
    input wire solve_done,
    input wire pivot_fail,
    input wire [15:0] unrefined_err,
    input wire [7:0] delay_int,
    input wire [15:0] delay_frac,
    input wire [71:0] farrow_coef,
    input wire [35:0] gain,
    input wire [35:0] dc,
    input wire [35:0] recip,
    input wire [5:0] recip_shift,
    output wire cap_rd_en,
    output wire cap_rd_sel,
    output wire [`SBD_CAP_BEAT_W-1:0] cap_rd_addr,
    input wire [`SBD_BEAT_W-1:0] cap_rd_data,
    output wire acc_rd_en,
    output wire [`SBD_ACC_ADDR_W-1:0] acc_rd_addr,
    input wire [`SBD_ACC_DATA_W-1:0] acc_rd_data,
    output wire [`SBD_SOL_ADDR_W-1:0] sol_rd_addr,
    input wire [`SBD_SOL_DATA_W-1:0] sol_rd_data,
    output wire coef_wr_en,
    output wire [`SBD_CHAIN_SEL_W-1:0] coef_chain,
    output wire [$clog2(`SBD_COEFS)-1:0] coef_index,
    output wire coef_part,
    output wire [`SBD_COEF_W-1:0] coef_wr_data,
    output wire coef_rd_prev,
    input wire [`SBD_COEF_W-1:0] coef_rd_data,
    input wire [`SBD_COEF_VEC_W-1:0] pending
);

  localparam CH = `SBD_CHAINS;
  localparam CHAIN_W = `SBD_CHAIN_SEL_W;
  localparam ADDR_W = `SBD_APB_ADDR_W;
  localparam DATA_W = `SBD_APB_DATA_W;
  localparam OFFSET_W = $clog2(`SBD_CHAIN_STRIDE);
  localparam LIMIT_W = `SBD_GAIN_LIMIT_W;
  localparam COEF_W = `SBD_COEF_W;
  localparam PART_W = 18;
  localparam CNT_W = 32;
  localparam WORD_W = `SBD_MEM_WORD_W;
  localparam SEL_W = `SBD_MEM_SEL_W;
  localparam ITEM_W = 15;
  localparam INDEX_W = $clog2(`SBD_COEFS);
  localparam WPART_W = 3;
  localparam REG_W = 6;
  localparam [ADDR_W-1:0] WORD_MASK = {{(ADDR_W - `SBD_REG_WORD_LSB) {1'b1}}, 2'b00};

  // Register numbers
  localparam [REG_W-1:0] R_SEQ_CTRL = 6'd0;
  localparam [REG_W-1:0] R_SEQ_CMD = 6'd1;
  localparam [REG_W-1:0] R_SEQ_STATUS = 6'd2;
  localparam [REG_W-1:0] R_SETTLE = 6'd3;
  localparam [REG_W-1:0] R_RETRY = 6'd4;
  localparam [REG_W-1:0] R_CLIP_MAX = 6'd5;
  localparam [REG_W-1:0] R_LOW_POWER = 6'd6;
  localparam [REG_W-1:0] R_ALIGN_RATIO = 6'd7;
  localparam [REG_W-1:0] R_LOADING = 6'd8;
  localparam [REG_W-1:0] R_MU = 6'd9;
  localparam [REG_W-1:0] R_REFINE = 6'd10;
  localparam [REG_W-1:0] R_REFINE_THRESH = 6'd11;
  localparam [REG_W-1:0] R_VERIFY_MARGIN = 6'd12;
  localparam [REG_W-1:0] R_COMMIT_LEAD = 6'd13;
  localparam [REG_W-1:0] R_DISCARD = 6'd14;
  localparam [REG_W-1:0] R_REFINED = 6'd35;
  localparam [REG_W-1:0] R_ALIGN_DELAY = 6'd18;
  localparam [REG_W-1:0] R_GAIN_I = 6'd19;
  localparam [REG_W-1:0] R_GAIN_Q = 6'd20;
  localparam [REG_W-1:0] R_DC_I = 6'd21;
  localparam [REG_W-1:0] R_DC_Q = 6'd22;
  localparam [REG_W-1:0] R_RECIP_I = 6'd23;
  localparam [REG_W-1:0] R_RECIP_Q = 6'd24;
  localparam [REG_W-1:0] R_RECIP_SHIFT = 6'd25;
  localparam [REG_W-1:0] R_FARROW = 6'd26;
  localparam [REG_W-1:0] R_ITER_CYCLES = 6'd30;
  localparam [REG_W-1:0] R_UNREFINED = 6'd31;
  localparam [REG_W-1:0] R_MEM_ADDR = 6'd32;
  localparam [REG_W-1:0] R_MEM_DATA = 6'd33;
  localparam [REG_W-1:0] R_GAIN_LIMIT = 6'd34;
  localparam [REG_W-1:0] R_STEADY_RHO = 6'd36;
  localparam [REG_W-1:0] R_UNSTEADY = 6'd37;
  localparam [REG_W-1:0] R_NONE = 6'd63;

  localparam [`SBD_SEQ_MODE_W-1:0] MODE_BAD = 2'd3;
  localparam [SEL_W-1:0] MEM_LAST = `SBD_MEM_SOLUTION;
  localparam [ITEM_W-1:0] COEF_ITEMS = `SBD_COEFS;

  // Memory sizes in words, the accumulators ending with Ez
  localparam [WORD_W-1:0] CAP_WORDS = 3 * `SBD_CAP_BEATS;
  localparam [WORD_W-1:0] ACC_WORDS = 6 * (`SBD_ACC_X + 1);
  localparam [WORD_W-1:0] COEF_WORDS = 2 * `SBD_COEFS;
  localparam [WORD_W-1:0] SOL_WORDS = 4 * `SBD_COEFS;

  localparam [16:0] THIRD = 17'd43691;
  localparam THIRD_SHIFT = 17;
  localparam THIRD_PROD_W = 32;

  function automatic [REG_W-1:0] reg_number;
    input [ADDR_W-1:0] addr;
    reg [ADDR_W-1:0] word;
    begin
      word = addr & WORD_MASK;
      case (word)
        `SBD_REG_SEQ_CTRL:       reg_number = R_SEQ_CTRL;
        `SBD_REG_SEQ_CMD:        reg_number = R_SEQ_CMD;
        `SBD_REG_SEQ_STATUS:     reg_number = R_SEQ_STATUS;
        `SBD_REG_SETTLE:         reg_number = R_SETTLE;
        `SBD_REG_RETRY:          reg_number = R_RETRY;
        `SBD_REG_CLIP_MAX:       reg_number = R_CLIP_MAX;
        `SBD_REG_LOW_POWER:      reg_number = R_LOW_POWER;
        `SBD_REG_ALIGN_RATIO:    reg_number = R_ALIGN_RATIO;
        `SBD_REG_LOADING:        reg_number = R_LOADING;
        `SBD_REG_MU:             reg_number = R_MU;
        `SBD_REG_REFINE:         reg_number = R_REFINE;
        `SBD_REG_REFINE_THRESH:  reg_number = R_REFINE_THRESH;
        `SBD_REG_VERIFY_MARGIN:  reg_number = R_VERIFY_MARGIN;
        `SBD_REG_COMMIT_LEAD:    reg_number = R_COMMIT_LEAD;
        `SBD_REG_STEADY_RHO:     reg_number = R_STEADY_RHO;
        `SBD_REG_DISCARD_TDD:    reg_number = R_DISCARD;
        `SBD_REG_DISCARD_OBS:    reg_number = R_DISCARD + 6'd1;
        `SBD_REG_DISCARD_CLIP:   reg_number = R_DISCARD + 6'd2;
        `SBD_REG_DISCARD_LOWPWR: reg_number = R_DISCARD + 6'd3;
        `SBD_REG_DISCARD_UNSTEADY: reg_number = R_UNSTEADY;
        `SBD_REG_ALIGN_DELAY:    reg_number = R_ALIGN_DELAY;
        `SBD_REG_GAIN_I:         reg_number = R_GAIN_I;
        `SBD_REG_GAIN_Q:         reg_number = R_GAIN_Q;
        `SBD_REG_DC_I:           reg_number = R_DC_I;
        `SBD_REG_DC_Q:           reg_number = R_DC_Q;
        `SBD_REG_RECIP_I:        reg_number = R_RECIP_I;
        `SBD_REG_RECIP_Q:        reg_number = R_RECIP_Q;
        `SBD_REG_RECIP_SHIFT:    reg_number = R_RECIP_SHIFT;
        `SBD_REG_FARROW0:        reg_number = R_FARROW;
        `SBD_REG_FARROW1:        reg_number = R_FARROW + 6'd1;
        `SBD_REG_FARROW2:        reg_number = R_FARROW + 6'd2;
        `SBD_REG_FARROW3:        reg_number = R_FARROW + 6'd3;
        `SBD_REG_ITER_CYCLES:    reg_number = R_ITER_CYCLES;
        `SBD_REG_UNREFINED_ERR:  reg_number = R_UNREFINED;
        `SBD_REG_MEM_ADDR:       reg_number = R_MEM_ADDR;
        `SBD_REG_MEM_DATA:       reg_number = R_MEM_DATA;

        `SBD_REG_REFINED_LOADING: reg_number = R_REFINED;
        default: begin
          if (word[OFFSET_W-1:0] == {{(OFFSET_W - 8) {1'b0}}, `SBD_REG_GAIN_LIMIT} &&
              word[ADDR_W-1:OFFSET_W] >= 1 && word[ADDR_W-1:OFFSET_W] <= CH) begin
            reg_number = R_GAIN_LIMIT;
          end else begin
            reg_number = R_NONE;
          end
        end
      endcase
    end
  endfunction

  function automatic [DATA_W-1:0] sign_part;
    input [PART_W-1:0] value;
    begin
      sign_part = {{(DATA_W - PART_W) {value[PART_W-1]}}, value};
    end
  endfunction

  wire [REG_W-1:0] setup_reg = reg_number(setup_addr);
  wire [REG_W-1:0] access_reg = reg_number(access_addr);
  // Chain of a GAIN_LIMIT address, whose page is the chain plus one
  wire [CHAIN_W-1:0] setup_chain = setup_addr[OFFSET_W+:CHAIN_W] - 1'b1;
  wire [CHAIN_W-1:0] access_chain = access_addr[OFFSET_W+:CHAIN_W] - 1'b1;
  wire [REG_W-1:0] write_reg = wr_en ? access_reg : R_NONE;

  // Settings
  reg [`SBD_SEQ_MODE_W-1:0] mode_reg;
  reg [CHAIN_W-1:0] chain_reg;
  reg [CH-1:0] mask_reg;
  reg [`SBD_SEQ_ROT_W-1:0] rot_reg;
  reg [15:0] settle_reg;
  reg [`SBD_RETRY_TRIES_W-1:0] tries_reg;
  reg [`SBD_RETRY_HOLDOFF_W-1:0] holdoff_reg;
  reg [15:0] clip_max_reg;
  reg [31:0] low_power_reg;
  reg [7:0] align_ratio_reg;
  reg [7:0] loading_reg;
  reg [7:0] refined_reg;
  reg [15:0] mu_reg;
  reg [4:0] refine_reg;
  reg [31:0] refine_thresh_reg;
  reg [15:0] margin_reg;
  reg [8:0] lead_reg;
  reg [`SBD_STEADY_RHO_W-1:0] rho_reg;
  reg [15:0] unrefined_reg;

  localparam [DATA_W-1:0] RST_RETRY = `SBD_RST_RETRY;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg          <= `SBD_SEQ_MODE_IDLE;
      chain_reg         <= {CHAIN_W{1'b0}};
      mask_reg          <= {CH{1'b0}};
      rot_reg           <= {`SBD_SEQ_ROT_W{1'b0}};
      settle_reg        <= `SBD_RST_SETTLE;
      tries_reg         <= RST_RETRY[`SBD_RETRY_TRIES_LSB+:`SBD_RETRY_TRIES_W];
      holdoff_reg       <= RST_RETRY[`SBD_RETRY_HOLDOFF_LSB+:`SBD_RETRY_HOLDOFF_W];
      clip_max_reg      <= `SBD_RST_CLIP_MAX;
      low_power_reg     <= `SBD_RST_LOW_POWER;
      align_ratio_reg   <= `SBD_RST_ALIGN_RATIO;
      loading_reg       <= `SBD_RST_LOADING;
      refined_reg       <= `SBD_RST_REFINED_LOADING;
      mu_reg            <= `SBD_RST_MU;
      refine_reg        <= `SBD_RST_REFINE;
      refine_thresh_reg <= `SBD_RST_REFINE_THRESH;
      margin_reg        <= `SBD_RST_VERIFY_MARGIN;
      lead_reg          <= `SBD_RST_COMMIT_LEAD;
      rho_reg           <= `SBD_RST_STEADY_RHO;
      unrefined_reg     <= 16'd0;
    end else begin
      case (write_reg)
        R_SEQ_CTRL: begin
          mode_reg  <= access_wdata[`SBD_SEQ_CTRL_MODE_LSB+:`SBD_SEQ_MODE_W];
          chain_reg <= access_wdata[`SBD_SEQ_CTRL_CHAIN_LSB+:CHAIN_W];
          mask_reg  <= access_wdata[`SBD_SEQ_CTRL_MASK_LSB+:CH];
          rot_reg   <= access_wdata[`SBD_SEQ_CTRL_ROT_LSB+:`SBD_SEQ_ROT_W];
        end
        R_SETTLE:        settle_reg <= access_wdata[15:0];
        R_RETRY: begin
          tries_reg   <= access_wdata[`SBD_RETRY_TRIES_LSB+:`SBD_RETRY_TRIES_W];
          holdoff_reg <= access_wdata[`SBD_RETRY_HOLDOFF_LSB+:`SBD_RETRY_HOLDOFF_W];
        end
        R_CLIP_MAX:      clip_max_reg <= access_wdata[15:0];
        R_LOW_POWER:     low_power_reg <= access_wdata;
        R_ALIGN_RATIO:   align_ratio_reg <= access_wdata[7:0];
        R_LOADING:       loading_reg <= access_wdata[7:0];
        R_REFINED:       refined_reg <= access_wdata[7:0];
        R_MU:            mu_reg <= access_wdata[15:0];
        R_REFINE:        refine_reg <= access_wdata[4:0];
        R_REFINE_THRESH: refine_thresh_reg <= access_wdata;
        R_VERIFY_MARGIN: margin_reg <= access_wdata[15:0];
        R_COMMIT_LEAD:   lead_reg <= access_wdata[8:0];
        R_STEADY_RHO:    rho_reg <= access_wdata[`SBD_STEADY_RHO_W-1:0];
        default:         ;
      endcase
      if (solve_done && !pivot_fail) begin
        unrefined_reg <= unrefined_err;
      end
    end
  end

  assign refine_loading = refined_reg;

  // Gain limits
  wire [CH*LIMIT_W-1:0] limit_all;

  genvar k;
  generate
    for (k = 0; k < CH; k = k + 1) begin : g_limit
      reg [LIMIT_W-1:0] limit_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          limit_reg <= `SBD_RST_GAIN_LIMIT;
        end else if (write_reg == R_GAIN_LIMIT && access_chain == k) begin
          limit_reg <= access_wdata[LIMIT_W-1:0];
        end
      end

      assign limit_all[k*LIMIT_W+:LIMIT_W] = limit_reg;
    end
  endgenerate

  // Discarded captures by reason, cleared by a write, saturating. Reasons 0
  // to 3 are the capture rules and reason 4 the unsteady verify tries.
  localparam REASONS = 5;

  wire [REASONS*CNT_W-1:0] discard_all;

  generate
    for (k = 0; k < REASONS; k = k + 1) begin : g_discard
      localparam [REG_W-1:0] NUMBER = k < 4 ? R_DISCARD + k : R_UNSTEADY;
      reg  [CNT_W-1:0] count_reg;
      wire             clear = write_reg == NUMBER;
      wire             count = discard_event && discard_reason == k;
      wire [CNT_W-1:0] base = clear ? {CNT_W{1'b0}} : count_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {CNT_W{1'b0}};
        end else if (count && base != {CNT_W{1'b1}}) begin
          count_reg <= base + 1'b1;
        end else begin
          count_reg <= base;
        end
      end

      assign discard_all[k*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  // Memory address: word index, and the item and word within it. We divide
  // the written index by three in the setup phase, as a product by 2^17 / 3.
  reg [WORD_W-1:0] mem_word_reg;
  reg [SEL_W-1:0] mem_sel_reg;
  reg [CHAIN_W-1:0] mem_chain_reg;
  reg [ITEM_W-1:0] item_reg;
  reg [WPART_W-1:0] part_reg;
  reg [THIRD_PROD_W-1:0] third_reg;

  always @(posedge clk) begin
    third_reg <= setup_wdata[WORD_W-1:0] * THIRD;
  end

  wire [WORD_W-1:0] write_word = access_wdata[`SBD_MEM_ADDR_WORD_LSB+:WORD_W];
  wire [SEL_W-1:0] write_sel = access_wdata[`SBD_MEM_ADDR_MEM_LSB+:SEL_W];
  wire [ITEM_W-1:0] third = third_reg[THIRD_PROD_W-1:THIRD_SHIFT];
  wire [WORD_W-1:0] third_times3 = {third, 1'b0} + {1'b0, third};
  wire [1:0] third_rest = write_word[1:0] - third_times3[1:0];
  wire unused_third = &{
    1'b0, third_reg[THIRD_SHIFT-1:0], third_times3[WORD_W-1:2], setup_wdata[DATA_W-1:WORD_W]
  };

  reg [WPART_W-1:0] last_part;
  reg [WORD_W-1:0] mem_words;
  reg [ITEM_W-1:0] item_next;
  reg [WPART_W-1:0] part_next;
  reg [SEL_W-1:0] sel_next;

  // Item size and memory size
  always @* begin
    case (mem_sel_reg)
      `SBD_MEM_Z, `SBD_MEM_Y: begin
        last_part = 3'd2;
        mem_words = CAP_WORDS;
      end
      `SBD_MEM_ACC: begin
        last_part = 3'd5;
        mem_words = ACC_WORDS;
      end
      `SBD_MEM_SOLUTION: begin
        last_part = 3'd1;
        mem_words = SOL_WORDS;
      end
      default: begin
        last_part = 3'd1;
        mem_words = COEF_WORDS;
      end
    endcase
  end

  wire past_end = mem_word_reg >= mem_words;

  wire mem_step = (wr_en | rd_en) && access_reg == R_MEM_DATA;

  always @* begin
    item_next = item_reg;
    part_next = part_reg;
    sel_next  = mem_sel_reg;
    if (write_reg == R_MEM_ADDR) begin
      sel_next = write_sel;
      case (write_sel)
        `SBD_MEM_Z, `SBD_MEM_Y: begin
          item_next = third;
          part_next = {1'b0, third_rest};
        end
        `SBD_MEM_ACC: begin
          item_next = {1'b0, third[ITEM_W-1:1]};
          part_next = {1'b0, third_rest} + (third[0] ? 3'd3 : 3'd0);
        end
        default: begin
          item_next = write_word[WORD_W-1:1];
          part_next = {2'b00, write_word[0]};
        end
      endcase
    end else if (mem_step) begin
      if (part_reg == last_part) begin
        part_next = {WPART_W{1'b0}};
        item_next = item_reg + 1'b1;
      end else begin
        part_next = part_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_word_reg  <= {WORD_W{1'b0}};
      mem_sel_reg   <= {SEL_W{1'b0}};
      mem_chain_reg <= {CHAIN_W{1'b0}};
      item_reg      <= {ITEM_W{1'b0}};
      part_reg      <= {WPART_W{1'b0}};
    end else begin
      item_reg <= item_next;
      part_reg <= part_next;
      mem_sel_reg <= sel_next;
      if (write_reg == R_MEM_ADDR) begin
        mem_word_reg  <= write_word;
        mem_chain_reg <= access_wdata[`SBD_MEM_ADDR_CHAIN_LSB+:CHAIN_W];
      end else if (mem_step) begin
        mem_word_reg <= mem_word_reg + 1'b1;
      end
    end
  end

  // Memory ports
  wire coef_item = item_reg < COEF_ITEMS;
  wire [INDEX_W-1:0] item_index = item_reg[INDEX_W-1:0];
  // The solver registers its readback, so it is addressed a cycle ahead
  wire x0_item = item_next >= COEF_ITEMS;
  wire [`SBD_SOL_ADDR_W-1:0] sol_base = x0_item ? `SBD_SOL_X0_BASE - `SBD_COEFS : 0;

  assign cap_rd_en    = !busy && (sel_next == `SBD_MEM_Z || sel_next == `SBD_MEM_Y);
  assign cap_rd_sel   = sel_next == `SBD_MEM_Y;
  assign cap_rd_addr  = item_next[`SBD_CAP_BEAT_W-1:0];
  assign acc_rd_en    = !busy && sel_next == `SBD_MEM_ACC;
  assign acc_rd_addr  = item_next[`SBD_ACC_ADDR_W-1:0];
  assign sol_rd_addr  = item_next[`SBD_SOL_ADDR_W-1:0] + sol_base;
  assign coef_chain   = mem_chain_reg;
  assign coef_index   = item_index;
  assign coef_part    = part_reg[0];
  assign coef_wr_data = access_wdata[COEF_W-1:0];
  assign coef_rd_prev = mem_sel_reg == `SBD_MEM_PREV;

  // MEM_DATA read word
  reg [DATA_W-1:0] mem_value;

  always @* begin
    mem_value = {DATA_W{1'b0}};
    case (mem_sel_reg)
      `SBD_MEM_Z, `SBD_MEM_Y: mem_value = cap_rd_data[part_reg[1:0]*DATA_W+:DATA_W];
      `SBD_MEM_ACC:           mem_value = acc_rd_data[part_reg*DATA_W+:DATA_W];
      `SBD_MEM_COEF, `SBD_MEM_PREV: begin
        if (coef_item) begin
          mem_value = sign_part(coef_rd_data);
        end
      end
      `SBD_MEM_PENDING: begin
        if (coef_item) begin
          mem_value = sign_part(pending[{item_index, part_reg[0]}*COEF_W+:COEF_W]);
        end
      end
      `SBD_MEM_SOLUTION: begin
        if (item_reg < 2 * COEF_ITEMS) begin
          mem_value = sol_rd_data[part_reg[0]*DATA_W+:DATA_W];
        end
      end
      default:                ;
    endcase
  end

  // Access rules
  wire [`SBD_SEQ_MODE_W-1:0] wr_mode = access_wdata[`SBD_SEQ_CTRL_MODE_LSB+:`SBD_SEQ_MODE_W];
  wire cmd_runs = access_wdata[`SBD_SEQ_CMD_START] | access_wdata[`SBD_SEQ_CMD_INIT];
  wire cmd_several = (access_wdata[`SBD_SEQ_CMD_START] & access_wdata[`SBD_SEQ_CMD_STOP]) |
      (access_wdata[`SBD_SEQ_CMD_START] & access_wdata[`SBD_SEQ_CMD_INIT]) |
      (access_wdata[`SBD_SEQ_CMD_STOP] & access_wdata[`SBD_SEQ_CMD_INIT]);
  wire idle_memory = mem_sel_reg == `SBD_MEM_COEF || mem_sel_reg == `SBD_MEM_PREV;
  wire read_only = access_reg == R_SEQ_STATUS || (access_reg >= R_ALIGN_DELAY &&
      access_reg <= R_UNREFINED);

  // Engine busy in the cycle before the setup phase, when the RAMs are read
  // for it. We refuse the read if the engine was busy then, because the port
  // was not read for it and still holds an older word. Both flops reset to
  // busy: the RAM read in a reset cycle is not trusted, so a read set up in
  // the last reset cycle or in the first cycle after reset is refused.
  reg busy_delay_reg;
  reg read_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_delay_reg <= 1'b1;
      read_busy_reg  <= 1'b1;
    end else begin
      busy_delay_reg <= busy;
      read_busy_reg  <= busy_delay_reg;
    end
  end

  reg rule_err;

  always @* begin
    rule_err = 1'b0;
    case (access_reg)
      R_SEQ_CTRL:    rule_err = access_write && wr_mode == MODE_BAD;
      R_SEQ_CMD:     rule_err = access_write && ((cmd_runs && busy) || cmd_several);
      R_REFINE:      rule_err = access_write && access_wdata[4:0] > `SBD_REFINE_MAX;
      R_COMMIT_LEAD: rule_err = access_write && access_wdata[8:0] > `SBD_COMMIT_LEAD_MAX;
      R_GAIN_LIMIT: begin
        rule_err = access_write && (access_wdata[LIMIT_W-1:0] > `SBD_GAIN_LIMIT_MAX ||
            owned[access_chain]);
      end
      R_MEM_DATA: begin
        rule_err = mem_sel_reg > MEM_LAST || past_end || (!idle_memory && (busy || read_busy_reg)) ||
            (access_write && (mem_sel_reg != `SBD_MEM_COEF || owned[mem_chain_reg]));
      end
      default:       rule_err = 1'b0;
    endcase
  end

  assign err = (access_write && read_only) || rule_err;

  // Read data
  reg [DATA_W-1:0] read_value;

  always @* begin
    read_value = {DATA_W{1'b0}};
    case (setup_reg)
      R_SEQ_CTRL: begin
        read_value[`SBD_SEQ_CTRL_MODE_LSB+:`SBD_SEQ_MODE_W] = mode_reg;
        read_value[`SBD_SEQ_CTRL_CHAIN_LSB+:CHAIN_W]        = chain_reg;
        read_value[`SBD_SEQ_CTRL_MASK_LSB+:CH]              = mask_reg;
        read_value[`SBD_SEQ_CTRL_ROT_LSB+:`SBD_SEQ_ROT_W]   = rot_reg;
      end
      R_SEQ_STATUS: begin
        read_value[`SBD_SEQ_STATUS_STEP_LSB+:`SBD_SEQ_STEP_W] = step;
        read_value[`SBD_SEQ_STATUS_CHAIN_LSB+:CHAIN_W]        = status_chain;
        read_value[`SBD_SEQ_STATUS_BUSY]                      = busy;
        read_value[`SBD_SEQ_STATUS_STOP]                      = stop_pending;
        read_value[`SBD_SEQ_STATUS_SKIP_LSB+:CH]              = skipped;
      end
      R_SETTLE:        read_value[15:0] = settle_reg;
      R_RETRY: begin
        read_value[`SBD_RETRY_TRIES_LSB+:`SBD_RETRY_TRIES_W]     = tries_reg;
        read_value[`SBD_RETRY_HOLDOFF_LSB+:`SBD_RETRY_HOLDOFF_W] = holdoff_reg;
      end
      R_CLIP_MAX:      read_value[15:0] = clip_max_reg;
      R_LOW_POWER:     read_value = low_power_reg;
      R_ALIGN_RATIO:   read_value[7:0] = align_ratio_reg;
      R_LOADING:       read_value[7:0] = loading_reg;
      R_REFINED:       read_value[7:0] = refined_reg;
      R_MU:            read_value[15:0] = mu_reg;
      R_REFINE:        read_value[4:0] = refine_reg;
      R_REFINE_THRESH: read_value = refine_thresh_reg;
      R_VERIFY_MARGIN: read_value[15:0] = margin_reg;
      R_COMMIT_LEAD:   read_value[8:0] = lead_reg;
      R_STEADY_RHO:    read_value[`SBD_STEADY_RHO_W-1:0] = rho_reg;
      R_DISCARD, R_DISCARD + 6'd1, R_DISCARD + 6'd2, R_DISCARD + 6'd3: begin
        read_value = discard_all[(setup_reg-R_DISCARD)*CNT_W+:CNT_W];
      end
      R_UNSTEADY:      read_value = discard_all[4*CNT_W+:CNT_W];
      R_ALIGN_DELAY: begin
        read_value[7:0] = delay_int;
        read_value[`SBD_ALIGN_DELAY_FRAC_LSB+:16] = delay_frac;
      end
      R_GAIN_I:        read_value = sign_part(gain[0+:PART_W]);
      R_GAIN_Q:        read_value = sign_part(gain[PART_W+:PART_W]);
      R_DC_I:          read_value = sign_part(dc[0+:PART_W]);
      R_DC_Q:          read_value = sign_part(dc[PART_W+:PART_W]);
      R_RECIP_I:       read_value = sign_part(recip[0+:PART_W]);
      R_RECIP_Q:       read_value = sign_part(recip[PART_W+:PART_W]);
      R_RECIP_SHIFT:   read_value[5:0] = recip_shift;
      R_FARROW, R_FARROW + 6'd1, R_FARROW + 6'd2, R_FARROW + 6'd3: begin
        read_value = sign_part(farrow_coef[(setup_reg-R_FARROW)*PART_W+:PART_W]);
      end
      R_ITER_CYCLES:   read_value = iter_cycles;
      R_UNREFINED:     read_value[15:0] = unrefined_reg;
      R_MEM_ADDR: begin
        read_value[`SBD_MEM_ADDR_WORD_LSB+:WORD_W] = mem_word_reg;
        read_value[`SBD_MEM_ADDR_MEM_LSB+:SEL_W] = mem_sel_reg;
        read_value[`SBD_MEM_ADDR_CHAIN_LSB+:CHAIN_W] = mem_chain_reg;
      end
      R_MEM_DATA:      read_value = mem_value;
      R_GAIN_LIMIT:    read_value[LIMIT_W-1:0] = limit_all[setup_chain*LIMIT_W+:LIMIT_W];
      default:         ;
    endcase
  end

  assign hit           = setup_reg != R_NONE;
  assign rdata         = read_value;

  // Outputs
  assign mode          = mode_reg;
  assign seq_chain     = chain_reg;
  assign mask          = mask_reg;
  assign lane_rot      = rot_reg;
  assign cmd_start     = write_reg == R_SEQ_CMD && access_wdata[`SBD_SEQ_CMD_START];
  assign cmd_stop      = write_reg == R_SEQ_CMD && access_wdata[`SBD_SEQ_CMD_STOP];
  assign cmd_init      = write_reg == R_SEQ_CMD && access_wdata[`SBD_SEQ_CMD_INIT];
  assign settle        = settle_reg;
  assign tries         = tries_reg;
  assign holdoff       = holdoff_reg;
  assign clip_max      = clip_max_reg;
  assign low_power     = low_power_reg;
  assign align_ratio   = align_ratio_reg;
  assign loading       = loading_reg;
  assign mu            = mu_reg;
  assign refine_steps  = refine_reg;
  assign refine_thresh = refine_thresh_reg;
  assign verify_margin = margin_reg;
  assign commit_lead   = lead_reg;
  assign steady_rho    = rho_reg;
  assign gain_limit    = limit_all;
  assign coef_wr_en    = write_reg == R_MEM_DATA;

endmodule
