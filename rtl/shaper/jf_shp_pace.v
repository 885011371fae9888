// ============================================================================
// jf_shp_pace.v : pacing engine, GCRA update and eligibility times
// ============================================================================

module jf_shp_pace (
    clk,
    rst_n,
    time_ns,
    qm_pace_valid,
    qm_pace_kind,
    qm_pace_queue,
    qm_pace_gen,
    qm_pace_rank,
    qm_pace_index,
    qm_pace_length,
    qm_pace_time,
    qm_pace_reinsert,
    regs_pcfg_valid,
    regs_pcfg_write,
    regs_pcfg_field,
    regs_pcfg_queue,
    regs_pcfg_data,
    pace_ins_valid,
    pace_ins_kind,
    pace_ins_entry,
    pace_pcfg_done,
    pace_pcfg_rdata,
    pace_init_done
);

  `include "jf_shp_params.vh"
  `include "jf_shp_defs.vh"

  // verilog_format: off
  input  wire                          clk;
  input  wire                          rst_n;
  input  wire [JF_SHP_ETIME_W-1:0]     time_ns;
  input  wire                          qm_pace_valid;
  input  wire                          qm_pace_kind;
  input  wire [JF_SHP_QUEUE_AW-1:0]    qm_pace_queue;
  input  wire [JF_SHP_GEN_W-1:0]       qm_pace_gen;
  input  wire [JF_SHP_RANK_W-1:0]      qm_pace_rank;
  input  wire [JF_SHP_INDEX_W-1:0]     qm_pace_index;
  input  wire [JF_SHP_LEN_W-1:0]       qm_pace_length;
  input  wire [JF_SHP_ETIME_W-1:0]     qm_pace_time;
  input  wire                          qm_pace_reinsert;
  input  wire                          regs_pcfg_valid;
  input  wire                          regs_pcfg_write;
  input  wire                          regs_pcfg_field;
  input  wire [JF_SHP_QUEUE_AW-1:0]    regs_pcfg_queue;
  input  wire [JF_SHP_GAP_W-1:0]       regs_pcfg_data;
  output wire                          pace_ins_valid;
  output wire                          pace_ins_kind;
  output wire [JF_SHP_ENT_W-1:0]       pace_ins_entry;
  output wire                          pace_pcfg_done;
  output wire [JF_SHP_COUNTER_W-1:0]   pace_pcfg_rdata;
  output wire                          pace_init_done;
  // verilog_format: on

  // ==========================================================================
  // Widths and request kinds
  // ==========================================================================

  // verilog_format: off
  localparam integer AW        = JF_SHP_QUEUE_AW;
  localparam integer TW        = JF_SHP_ETIME_W;
  localparam integer FW        = JF_SHP_GAP_FRAC_W;
  localparam integer LEN_LO_W  = JF_SHP_LEN_W / 2;
  localparam integer LEN_HI_W  = JF_SHP_LEN_W - LEN_LO_W;
  localparam integer PART_W    = JF_SHP_GAP_W + LEN_HI_W;
  localparam integer TAT_PAD_W = JF_SHP_TAT_W - JF_SHP_PROD_W;
  localparam integer TAU_PAD_W = JF_SHP_TAT_W - JF_SHP_TAU_W - FW;
  localparam integer DATA_PAD  = JF_SHP_COUNTER_W - JF_SHP_GAP_W;
  localparam integer LAST_INT  = JF_SHP_QUEUES - 1;

  localparam [1:0]    REQ_HEAD  = 2'd0;
  localparam [1:0]    REQ_SEND  = 2'd1;
  localparam [1:0]    REQ_CFG   = 2'd2;
  localparam [1:0]    REQ_SCRUB = 2'd3;
  // verilog_format: on

  localparam [AW-1:0] LAST_QUEUE = LAST_INT[AW-1:0];

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  reg          init_done_q;
  reg [AW-1:0] init_queue_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_queue_q <= {AW{1'b0}};
    end else if (!init_done_q) begin
      init_queue_q <= init_queue_q + 1'b1;
      init_done_q  <= (init_queue_q == LAST_QUEUE);
    end
  end

  assign pace_init_done = init_done_q;

  // ==========================================================================
  // P0: request select and word read
  // ==========================================================================

  reg cfg_busy_q;
  reg pcfg_done_q;
  reg [AW-1:0] scrub_queue_q;

  // Queue manager requests never wait. A register access takes the next
  // free cycle and the scrub takes every cycle left over.
  wire cfg_take_p0 = init_done_q && !qm_pace_valid && regs_pcfg_valid && !cfg_busy_q &&
      !pcfg_done_q;
  wire scrub_take_p0 = init_done_q && !qm_pace_valid && !cfg_take_p0;
  wire valid_p0 = qm_pace_valid || cfg_take_p0 || scrub_take_p0;

  reg [1:0] kind_p0;
  reg [AW-1:0] queue_p0;

  always @(*) begin
    if (qm_pace_valid) begin
      kind_p0  = (qm_pace_kind == JF_SHP_PACE_SEND) ? REQ_SEND : REQ_HEAD;
      queue_p0 = qm_pace_queue;
    end else if (cfg_take_p0) begin
      kind_p0  = REQ_CFG;
      queue_p0 = regs_pcfg_queue;
    end else begin
      kind_p0  = REQ_SCRUB;
      queue_p0 = scrub_queue_q;
    end
  end

  // A head arrival multiplies by zero, so its eligibility takes the same
  // adder as a send's
  wire [JF_SHP_LEN_W-1:0] length_p0 =
      (qm_pace_valid && qm_pace_kind == JF_SHP_PACE_SEND) ? qm_pace_length : {JF_SHP_LEN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_queue_q <= {AW{1'b0}};
    end else if (scrub_take_p0) begin
      scrub_queue_q <= scrub_queue_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_busy_q <= 1'b0;
    end else if (cfg_take_p0) begin
      cfg_busy_q <= 1'b1;
    end else if (pcfg_done_q) begin
      cfg_busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Pacing word RAM
  // ==========================================================================

  wire [JF_SHP_PW_W-1:0] ram_rd_word;
  wire                   wr_en_p3;
  wire [JF_SHP_PW_W-1:0] wr_word_p3;
  reg  [         AW-1:0] queue_p3;

  wire                   ram_wr_en = !init_done_q || wr_en_p3;
  wire [         AW-1:0] ram_wr_addr = init_done_q ? queue_p3 : init_queue_q;
  wire [JF_SHP_PW_W-1:0] ram_wr_data = init_done_q ? wr_word_p3 : {JF_SHP_PW_W{1'b0}};

  jf_ram_1r1w #(
      .DEPTH (JF_SHP_QUEUES),
      .WIDTH (JF_SHP_PW_W),
      .ADDR_W(AW)
  ) u_words (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (valid_p0),
      .rd_addr(queue_p0),
      .rd_data(ram_rd_word)
  );

  // ==========================================================================
  // Last write
  // ==========================================================================

  // Every request leaving P3 leaves its final word here, written or not.
  // Each younger request of the same queue takes it at P1, P2 and P3 in
  // turn, which covers every write that its RAM read missed.
  reg                   valid_p3;
  reg [JF_SHP_PW_W-1:0] last_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_q <= {JF_SHP_PW_W{1'b0}};
    end else if (valid_p3) begin
      last_word_q <= wr_word_p3;
    end
  end

  // ==========================================================================
  // P1: word forwarding, partial products
  // ==========================================================================

  reg                      valid_p1;
  reg [               1:0] kind_p1;
  reg [            AW-1:0] queue_p1;
  reg [  JF_SHP_GEN_W-1:0] gen_p1;
  reg [ JF_SHP_RANK_W-1:0] rank_p1;
  reg [JF_SHP_INDEX_W-1:0] index_p1;
  reg [  JF_SHP_LEN_W-1:0] length_p1;
  reg [            TW-1:0] time_p1;
  reg                      reinsert_p1;
  reg                      cfg_write_p1;
  reg                      cfg_field_p1;
  reg [  JF_SHP_GAP_W-1:0] cfg_data_p1;
  reg                      forward_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1     <= 1'b0;
      kind_p1      <= REQ_HEAD;
      queue_p1     <= {AW{1'b0}};
      gen_p1       <= {JF_SHP_GEN_W{1'b0}};
      rank_p1      <= {JF_SHP_RANK_W{1'b0}};
      index_p1     <= {JF_SHP_INDEX_W{1'b0}};
      length_p1    <= {JF_SHP_LEN_W{1'b0}};
      time_p1      <= {TW{1'b0}};
      reinsert_p1  <= 1'b0;
      cfg_write_p1 <= 1'b0;
      cfg_field_p1 <= JF_SHP_PF_GAP;
      cfg_data_p1  <= {JF_SHP_GAP_W{1'b0}};
      forward_p1   <= 1'b0;
    end else begin
      valid_p1     <= valid_p0;
      kind_p1      <= kind_p0;
      queue_p1     <= queue_p0;
      gen_p1       <= qm_pace_gen;
      rank_p1      <= qm_pace_rank;
      index_p1     <= qm_pace_index;
      length_p1    <= length_p0;
      time_p1      <= qm_pace_time;
      reinsert_p1  <= qm_pace_reinsert;
      cfg_write_p1 <= regs_pcfg_write;
      cfg_field_p1 <= regs_pcfg_field;
      cfg_data_p1  <= regs_pcfg_data;
      forward_p1   <= valid_p3 && (queue_p3 == queue_p0);
    end
  end

  wire [JF_SHP_PW_W-1:0] word_p1 = forward_p1 ? last_word_q : ram_rd_word;
  wire [JF_SHP_GAP_W-1:0] gap_p1 = word_p1[JF_SHP_PW_GAP_LSB+:JF_SHP_GAP_W];

  // First half of the multiply: two 24 x 7 partial products
  wire [PART_W-1:0] gap_ext_p1 = {{(PART_W - JF_SHP_GAP_W) {1'b0}}, gap_p1};
  wire [PART_W-1:0] part_lo_p1 =
      gap_ext_p1 * {{(PART_W - LEN_LO_W) {1'b0}}, length_p1[LEN_LO_W-1:0]};
  wire [PART_W-1:0] part_hi_p1 =
      gap_ext_p1 * {{(PART_W - LEN_HI_W) {1'b0}}, length_p1[JF_SHP_LEN_W-1:LEN_LO_W]};

  // ==========================================================================
  // P2: product sum, negated tau
  // ==========================================================================

  reg valid_p2;
  reg [1:0] kind_p2;
  reg [AW-1:0] queue_p2;
  reg [JF_SHP_GEN_W-1:0] gen_p2;
  reg [JF_SHP_RANK_W-1:0] rank_p2;
  reg [JF_SHP_INDEX_W-1:0] index_p2;
  reg [TW-1:0] time_p2;
  reg reinsert_p2;
  reg cfg_write_p2;
  reg cfg_field_p2;
  reg [JF_SHP_GAP_W-1:0] cfg_data_p2;
  reg [JF_SHP_PW_W-1:0] word_p2;
  reg [PART_W-1:0] part_lo_p2;
  reg [PART_W-1:0] part_hi_p2;
  reg forward_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2     <= 1'b0;
      kind_p2      <= REQ_HEAD;
      queue_p2     <= {AW{1'b0}};
      gen_p2       <= {JF_SHP_GEN_W{1'b0}};
      rank_p2      <= {JF_SHP_RANK_W{1'b0}};
      index_p2     <= {JF_SHP_INDEX_W{1'b0}};
      time_p2      <= {TW{1'b0}};
      reinsert_p2  <= 1'b0;
      cfg_write_p2 <= 1'b0;
      cfg_field_p2 <= JF_SHP_PF_GAP;
      cfg_data_p2  <= {JF_SHP_GAP_W{1'b0}};
      word_p2      <= {JF_SHP_PW_W{1'b0}};
      part_lo_p2   <= {PART_W{1'b0}};
      part_hi_p2   <= {PART_W{1'b0}};
      forward_p2   <= 1'b0;
    end else begin
      valid_p2     <= valid_p1;
      kind_p2      <= kind_p1;
      queue_p2     <= queue_p1;
      gen_p2       <= gen_p1;
      rank_p2      <= rank_p1;
      index_p2     <= index_p1;
      time_p2      <= time_p1;
      reinsert_p2  <= reinsert_p1;
      cfg_write_p2 <= cfg_write_p1;
      cfg_field_p2 <= cfg_field_p1;
      cfg_data_p2  <= cfg_data_p1;
      word_p2      <= word_p1;
      part_lo_p2   <= part_lo_p1;
      part_hi_p2   <= part_hi_p1;
      forward_p2   <= valid_p3 && (queue_p3 == queue_p1);
    end
  end

  wire [JF_SHP_PW_W-1:0] word_p2f = forward_p2 ? last_word_q : word_p2;
  wire [JF_SHP_TAU_W-1:0] tau_p2 = word_p2f[JF_SHP_PW_TAU_LSB+:JF_SHP_TAU_W];

  // Second half of the multiply, and the product less tau for the
  // eligibility time. The tau is placed at bit 12 and negated as its
  // complement plus one, so both sums are one carry-save add deep.
  wire [JF_SHP_PROD_W-1:0] part_lo_ext_p2 = {{(JF_SHP_PROD_W - PART_W) {1'b0}}, part_lo_p2};
  wire [JF_SHP_PROD_W-1:0] part_hi_ext_p2 = {part_hi_p2, {LEN_LO_W{1'b0}}};
  wire [JF_SHP_PROD_W-1:0] product_p2 = part_lo_ext_p2 + part_hi_ext_p2;
  wire [JF_SHP_TAT_W-1:0] tau_inverse_p2 = ~{{TAU_PAD_W{1'b0}}, tau_p2, {FW{1'b0}}};
  wire [JF_SHP_TAT_W-1:0] early_p2 =
      {{TAT_PAD_W{1'b0}}, part_lo_ext_p2} + {{TAT_PAD_W{1'b0}}, part_hi_ext_p2} +
      tau_inverse_p2 + {{(JF_SHP_TAT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // P3: GCRA update, eligibility time, word write
  // ==========================================================================

  reg [1:0] kind_p3;
  reg [JF_SHP_GEN_W-1:0] gen_p3;
  reg [JF_SHP_RANK_W-1:0] rank_p3;
  reg [JF_SHP_INDEX_W-1:0] index_p3;
  reg [TW-1:0] time_p3;
  reg reinsert_p3;
  reg cfg_write_p3;
  reg cfg_field_p3;
  reg [JF_SHP_GAP_W-1:0] cfg_data_p3;
  reg [JF_SHP_PW_W-1:0] word_p3;
  reg [JF_SHP_PROD_W-1:0] product_p3;
  reg [JF_SHP_TAT_W-1:0] early_p3;
  reg forward_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3     <= 1'b0;
      kind_p3      <= REQ_HEAD;
      queue_p3     <= {AW{1'b0}};
      gen_p3       <= {JF_SHP_GEN_W{1'b0}};
      rank_p3      <= {JF_SHP_RANK_W{1'b0}};
      index_p3     <= {JF_SHP_INDEX_W{1'b0}};
      time_p3      <= {TW{1'b0}};
      reinsert_p3  <= 1'b0;
      cfg_write_p3 <= 1'b0;
      cfg_field_p3 <= JF_SHP_PF_GAP;
      cfg_data_p3  <= {JF_SHP_GAP_W{1'b0}};
      word_p3      <= {JF_SHP_PW_W{1'b0}};
      product_p3   <= {JF_SHP_PROD_W{1'b0}};
      early_p3     <= {JF_SHP_TAT_W{1'b0}};
      forward_p3   <= 1'b0;
    end else begin
      valid_p3     <= valid_p2;
      kind_p3      <= kind_p2;
      queue_p3     <= queue_p2;
      gen_p3       <= gen_p2;
      rank_p3      <= rank_p2;
      index_p3     <= index_p2;
      time_p3      <= time_p2;
      reinsert_p3  <= reinsert_p2;
      cfg_write_p3 <= cfg_write_p2;
      cfg_field_p3 <= cfg_field_p2;
      cfg_data_p3  <= cfg_data_p2;
      word_p3      <= word_p2f;
      product_p3   <= product_p2;
      early_p3     <= early_p2;
      forward_p3   <= valid_p3 && (queue_p3 == queue_p2);
    end
  end

  wire [ JF_SHP_PW_W-1:0] word_p3f = forward_p3 ? last_word_q : word_p3;

  wire                    tat_valid_p3 = word_p3f[JF_SHP_PW_VALID];
  wire [JF_SHP_TAT_W-1:0] tat_p3 = word_p3f[JF_SHP_PW_TAT_LSB+:JF_SHP_TAT_W];
  wire [          TW-1:0] now_p3 = time_ns;

  // Both bases are summed side by side and the modular compare picks one,
  // so a single 44-bit adder stands between the word and the new TAT
  wire [JF_SHP_TAT_W-1:0] decision_p3 = {time_p3, {FW{1'b0}}};
  wire [JF_SHP_TAT_W-1:0] product_ext_p3 = {{TAT_PAD_W{1'b0}}, product_p3};
  wire [JF_SHP_TAT_W-1:0] ahead_p3 = decision_p3 - tat_p3;
  wire                    from_time_p3 = !tat_valid_p3 || !ahead_p3[JF_SHP_TAT_W-1];

  wire [JF_SHP_TAT_W-1:0] tat_from_time_p3 = decision_p3 + product_ext_p3;
  wire [JF_SHP_TAT_W-1:0] tat_from_tat_p3 = tat_p3 + product_ext_p3;
  wire [          TW-1:0] elig_from_time_p3;
  wire [          TW-1:0] elig_from_tat_p3;
  wire [          FW-1:0] time_frac_unused_p3;
  wire [          FW-1:0] tat_frac_unused_p3;

  assign {elig_from_time_p3, time_frac_unused_p3} = decision_p3 + early_p3;
  assign {elig_from_tat_p3, tat_frac_unused_p3}   = tat_p3 + early_p3;

  wire [JF_SHP_TAT_W-1:0] new_tat_p3 = from_time_p3 ? tat_from_time_p3 : tat_from_tat_p3;

  reg  [          TW-1:0] elig_p3;

  always @(*) begin
    if (kind_p3 == REQ_SEND) begin
      elig_p3 = from_time_p3 ? elig_from_time_p3 : elig_from_tat_p3;
    end else if (tat_valid_p3) begin
      elig_p3 = elig_from_tat_p3;
    end else begin
      elig_p3 = now_p3;
    end
  end

  // TAT scrub: a lag of 2^29 ns or more and less than 2^31 ns
  wire [TW-1:0] lag_p3 = now_p3 - tat_p3[JF_SHP_TAT_W-1:FW];
  wire stale_tat_p3 = tat_valid_p3 && !lag_p3[JF_SHP_HALF_RANGE_BIT] &&
      (lag_p3[JF_SHP_HALF_RANGE_BIT-1:JF_SHP_LAG_BIT] != 2'b00);

  // New word
  wire set_gap_p3 = cfg_write_p3 && (cfg_field_p3 == JF_SHP_PF_GAP);
  wire set_tau_p3 = cfg_write_p3 && (cfg_field_p3 == JF_SHP_PF_TAU);

  reg [JF_SHP_PW_W-1:0] new_word_p3;
  reg write_p3;

  always @(*) begin
    new_word_p3 = word_p3f;
    write_p3    = 1'b0;
    case (kind_p3)
      REQ_SEND: begin
        new_word_p3[JF_SHP_PW_TAT_LSB+:JF_SHP_TAT_W] = new_tat_p3;
        new_word_p3[JF_SHP_PW_VALID]                 = 1'b1;
        write_p3                                     = 1'b1;
      end
      REQ_CFG: begin
        if (set_gap_p3) begin
          new_word_p3[JF_SHP_PW_GAP_LSB+:JF_SHP_GAP_W] = cfg_data_p3;
        end
        if (set_tau_p3) begin
          new_word_p3[JF_SHP_PW_TAU_LSB+:JF_SHP_TAU_W] = cfg_data_p3[JF_SHP_TAU_W-1:0];
        end
        write_p3 = cfg_write_p3;
      end
      REQ_SCRUB: begin
        new_word_p3[JF_SHP_PW_VALID] = tat_valid_p3 && !stale_tat_p3;
        write_p3                     = stale_tat_p3;
      end
      default: begin
        write_p3 = 1'b0;
      end
    endcase
  end

  assign wr_en_p3   = valid_p3 && write_p3;
  assign wr_word_p3 = new_word_p3;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  reg ins_valid_q;
  reg ins_kind_q;
  reg [JF_SHP_ENT_W-1:0] ins_entry_q;
  reg [JF_SHP_COUNTER_W-1:0] pcfg_rdata_q;

  wire [JF_SHP_GAP_W-1:0] cfg_value_p3 = (cfg_field_p3 == JF_SHP_PF_GAP) ?
      new_word_p3[JF_SHP_PW_GAP_LSB+:JF_SHP_GAP_W] : new_word_p3[JF_SHP_PW_TAU_LSB+:JF_SHP_TAU_W];

  wire [JF_SHP_ENT_W-1:0] entry_p3;
  assign entry_p3[JF_SHP_ENT_QUEUE_LSB+:AW]             = queue_p3;
  assign entry_p3[JF_SHP_ENT_GEN_LSB+:JF_SHP_GEN_W]     = gen_p3;
  assign entry_p3[JF_SHP_ENT_RANK_LSB+:JF_SHP_RANK_W]   = rank_p3;
  assign entry_p3[JF_SHP_ENT_ELIG_LSB+:TW]              = elig_p3;
  assign entry_p3[JF_SHP_ENT_INDEX_LSB+:JF_SHP_INDEX_W] = index_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_valid_q  <= 1'b0;
      ins_kind_q   <= JF_SHP_INS_HEAD;
      ins_entry_q  <= {JF_SHP_ENT_W{1'b0}};
      pcfg_done_q  <= 1'b0;
      pcfg_rdata_q <= {JF_SHP_COUNTER_W{1'b0}};
    end else begin
      ins_valid_q <= valid_p3 && ((kind_p3 == REQ_HEAD) || (kind_p3 == REQ_SEND && reinsert_p3));
      pcfg_done_q <= valid_p3 && (kind_p3 == REQ_CFG);
      if (valid_p3 && (kind_p3 == REQ_HEAD || kind_p3 == REQ_SEND)) begin
        ins_kind_q  <= (kind_p3 == REQ_SEND) ? JF_SHP_INS_REINSERT : JF_SHP_INS_HEAD;
        ins_entry_q <= entry_p3;
      end
      if (valid_p3 && kind_p3 == REQ_CFG) begin
        pcfg_rdata_q <= {{DATA_PAD{1'b0}}, cfg_value_p3};
      end
    end
  end

  assign pace_ins_valid  = ins_valid_q;
  assign pace_ins_kind   = ins_kind_q;
  assign pace_ins_entry  = ins_entry_q;
  assign pace_pcfg_done  = pcfg_done_q;
  assign pace_pcfg_rdata = pcfg_rdata_q;

endmodule
