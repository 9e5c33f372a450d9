// ============================================================================
// etm_adm.v : enqueue admission, occupancy limits and free return
// ============================================================================

module etm_adm (
    clk,
    rst_n,
    s_axis_enq_tvalid,
    s_axis_enq_tready,
    s_axis_enq_tdata,
    enq_stop,
    qtb_adm_hold,
    cfg_closed_valid,
    cfg_closed_index,
    m_axis_free_tvalid,
    m_axis_free_tready,
    m_axis_free_tdata,
    init_done,
    cfg_max_len,
    cfg_pool_size,
    cfg_prio_reserve,
    cfg_dyn_shift,
    cfg_tbl_valid,
    cfg_tbl_write,
    cfg_tbl_id,
    cfg_tbl_index,
    cfg_tbl_wdata,
    adm_tbl_done,
    adm_tbl_rdata,
    dsc_free_valid,
    dsc_free_desc,
    adm_alloc,
    adm_dsc_wr_valid,
    adm_dsc_wr_desc,
    adm_dsc_wr_data,
    adm_qtb_valid,
    adm_qtb_queue,
    adm_qtb_desc,
    adm_qtb_len,
    deq_rel_valid,
    deq_rel_data,
    adm_evt_valid,
    adm_evt_data,
    adm_drop_invalid,
    adm_drop_len,
    adm_used_count,
    adm_init_done
);

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer DATA_W = HANDLE_W + LEN_W + COLOR_W;
  localparam integer CFG_W = COUNT_W + 1;
  localparam integer SCFG_W = GROUP_IDX_W + CFG_W;
  localparam integer CLOSED_ENTRIES = CLOSED_LEVELS * CLOSED_SLOTS;
  localparam [1:0] QUIET_DONE = 2'd3;
  localparam integer FREE_DEPTH = 8;
  localparam integer REL_DEPTH = 2;
  localparam integer FREE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam integer REL_CNT_W = $clog2(REL_DEPTH + 1);
  localparam integer INIT_W = QUEUE_IDX_W + 1;

  localparam [INIT_W-1:0] INIT_LAST = NUM_QUEUES[INIT_W-1:0] - 1'b1;
  localparam [QUEUE_W:0] QUEUE_LIMIT = NUM_QUEUES[QUEUE_W:0];
  localparam [COUNT_W-1:0] STATIC_RESET = NUM_DESCRIPTORS[COUNT_W-1:0];
  localparam [FREE_CNT_W:0] FREE_LIMIT = FREE_DEPTH[FREE_CNT_W:0];

  input wire clk;
  input wire rst_n;

  input wire s_axis_enq_tvalid;
  output wire s_axis_enq_tready;
  input wire [ENQ_W-1:0] s_axis_enq_tdata;

  output wire m_axis_free_tvalid;
  input wire m_axis_free_tready;
  output wire [FREE_W-1:0] m_axis_free_tdata;

  input wire init_done;
  input wire enq_stop;
  input wire qtb_adm_hold;
  input wire [CLOSED_ENTRIES-1:0] cfg_closed_valid;
  input wire [CLOSED_ENTRIES*ECC_ADDR_W-1:0] cfg_closed_index;
  input wire [LEN_W-1:0] cfg_max_len;
  input wire [COUNT_W-1:0] cfg_pool_size;
  input wire [COUNT_W-1:0] cfg_prio_reserve;
  input wire [11:0] cfg_dyn_shift;

  input wire cfg_tbl_valid;
  input wire cfg_tbl_write;
  input wire [TBL_ID_W-1:0] cfg_tbl_id;
  input wire [15:0] cfg_tbl_index;
  input wire [TBL_DATA_W-1:0] cfg_tbl_wdata;
  output reg adm_tbl_done;
  output reg [TBL_DATA_W-1:0] adm_tbl_rdata;

  input wire dsc_free_valid;
  input wire [DESC_W-1:0] dsc_free_desc;
  output wire adm_alloc;
  output wire adm_dsc_wr_valid;
  output wire [DESC_W-1:0] adm_dsc_wr_desc;
  output wire [DATA_W-1:0] adm_dsc_wr_data;
  output wire adm_qtb_valid;
  output wire [QUEUE_W-1:0] adm_qtb_queue;
  output wire [DESC_W-1:0] adm_qtb_desc;
  output wire [LEN_W-1:0] adm_qtb_len;

  input wire deq_rel_valid;
  input wire [FET_W-1:0] deq_rel_data;

  output wire adm_evt_valid;
  output wire [EVT_W-1:0] adm_evt_data;
  output wire adm_drop_invalid;
  output wire [LEN_W-1:0] adm_drop_len;
  output wire [COUNT_W-1:0] adm_used_count;
  output wire adm_init_done;

  // ==========================================================================
  // Table initialization
  // ==========================================================================
  reg [INIT_W-1:0] init_index_q;
  reg              init_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index_q <= {INIT_W{1'b0}};
      init_busy_q  <= 1'b1;
    end else if (init_busy_q) begin
      init_index_q <= init_index_q + 1'b1;
      init_busy_q  <= (init_index_q != INIT_LAST);
    end
  end

  assign adm_init_done = !init_busy_q;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  wire [ QUEUE_W-1:0] enq_queue = s_axis_enq_tdata[ENQ_QUEUE_LSB+:QUEUE_W];
  wire [   LEN_W-1:0] enq_len = s_axis_enq_tdata[ENQ_LEN_LSB+:LEN_W];
  wire [ COLOR_W-1:0] enq_color = s_axis_enq_tdata[ENQ_COLOR_LSB+:COLOR_W];

  wire                enq_fire = s_axis_enq_tvalid && s_axis_enq_tready;

  // Header checks that need no table
  reg  [REASON_W-1:0] enq_reason;
  always @(*) begin
    if ({1'b0, enq_queue} >= QUEUE_LIMIT) begin
      enq_reason = DROP_INVALID_QUEUE;
    end else if (enq_len == {LEN_W{1'b0}}) begin
      enq_reason = DROP_ZERO_LENGTH;
    end else if (enq_len > cfg_max_len) begin
      enq_reason = DROP_OVERSIZE;
    end else if (enq_color == COLOR_BAD) begin
      enq_reason = DROP_COLOR;
    end else begin
      enq_reason = DROP_NONE;
    end
  end

  reg                s1_valid_q;
  reg [HANDLE_W-1:0] s1_handle_q;
  reg [ QUEUE_W-1:0] s1_queue_q;
  reg [   LEN_W-1:0] s1_len_q;
  reg [ COLOR_W-1:0] s1_color_q;
  reg [REASON_W-1:0] s1_reason_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= enq_fire;
    end
  end

  always @(posedge clk) begin
    if (enq_fire) begin
      s1_handle_q <= s_axis_enq_tdata[ENQ_HANDLE_LSB+:HANDLE_W];
      s1_queue_q  <= enq_queue;
      s1_len_q    <= enq_len;
      s1_color_q  <= enq_color;
      s1_reason_q <= enq_reason;
    end
  end

  // ==========================================================================
  // Closed nodes
  // ==========================================================================
  // The queue and subscriber are looked up in the closed lists ahead of the
  // read stage, and the group once its subscriber entry has been read.
  wire [CLOSED_SLOTS-1:0] queue_closed_hit;
  wire [CLOSED_SLOTS-1:0] sub_closed_hit;
  wire [CLOSED_SLOTS-1:0] group_closed_hit;
  wire [ GROUP_IDX_W-1:0] d_group;

  genvar c;
  generate
    for (c = 0; c < CLOSED_SLOTS; c = c + 1) begin : g_closed
      localparam integer QUEUE_ENTRY = c;
      localparam integer SUB_ENTRY = CLOSED_SLOTS + c;
      localparam integer GROUP_ENTRY = 2 * CLOSED_SLOTS + c;
      wire [ECC_ADDR_W-1:0] queue_node = cfg_closed_index[QUEUE_ENTRY*ECC_ADDR_W+:ECC_ADDR_W];
      wire [ECC_ADDR_W-1:0] sub_node = cfg_closed_index[SUB_ENTRY*ECC_ADDR_W+:ECC_ADDR_W];
      wire [ECC_ADDR_W-1:0] group_node = cfg_closed_index[GROUP_ENTRY*ECC_ADDR_W+:ECC_ADDR_W];

      assign queue_closed_hit[c] = cfg_closed_valid[QUEUE_ENTRY] &&
                                   (queue_node == {{(ECC_ADDR_W - QUEUE_IDX_W) {1'b0}},
                                                   s1_queue_q[QUEUE_IDX_W-1:0]});
      assign sub_closed_hit[c] = cfg_closed_valid[SUB_ENTRY] &&
                                 (sub_node == {{(ECC_ADDR_W - SUB_IDX_W) {1'b0}},
                                               s1_queue_q[CLASS_IDX_W+:SUB_IDX_W]});
      assign group_closed_hit[c] = cfg_closed_valid[GROUP_ENTRY] &&
                                   (group_node == {{(ECC_ADDR_W - GROUP_IDX_W) {1'b0}}, d_group});
    end
  endgenerate

  // ==========================================================================
  // Release queue
  // ==========================================================================
  wire                 rel_empty;
  wire                 rel_full;
  wire [  QUEUE_W-1:0] rel_queue;
  wire [REL_CNT_W-1:0] rel_count;
  wire                 rel_pop;

  etm_fifo #(
      .DEPTH(REL_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_rel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (deq_rel_valid),
      .push_data(deq_rel_data[DEC_QUEUE_LSB+:QUEUE_W]),
      .pop      (rel_pop),
      .pop_data (rel_queue),
      .empty    (rel_empty),
      .full     (rel_full),
      .count    (rel_count)
  );

  // ==========================================================================
  // Read stage
  // ==========================================================================
  // Admission owns the read ports in the cycle after a handshake. Releases
  // take the other cycle of the slot, so a release never waits more than one.
  wire                   op_admit = s1_valid_q;
  wire                   op_release = !s1_valid_q && !rel_empty;
  wire [    QUEUE_W-1:0] op_queue = op_admit ? s1_queue_q : rel_queue;
  wire [QUEUE_IDX_W-1:0] op_qindex = op_queue[QUEUE_IDX_W-1:0];
  wire [  SUB_IDX_W-1:0] op_sindex = op_queue[CLASS_IDX_W+:SUB_IDX_W];

  assign rel_pop = op_release;

  // Table read, in a cycle without an admission
  reg                    tbl_read_wait_q;
  wire                   tbl_read_issue = tbl_read_wait_q && !s1_valid_q;
  wire                   tbl_is_queue = (cfg_tbl_id == TBL_QUEUE_CFG);
  wire                   tbl_is_sub = (cfg_tbl_id == TBL_SUB_CFG);

  wire [QUEUE_IDX_W-1:0] qcfg_rd_addr = op_admit ? op_qindex : cfg_tbl_index[QUEUE_IDX_W-1:0];
  wire [  SUB_IDX_W-1:0] scfg_rd_addr = op_admit ? op_sindex : cfg_tbl_index[SUB_IDX_W-1:0];

  reg                    d_valid_q;
  reg                    d_admit_q;
  reg  [    QUEUE_W-1:0] d_queue_q;
  reg  [   HANDLE_W-1:0] d_handle_q;
  reg  [      LEN_W-1:0] d_len_q;
  reg  [    COLOR_W-1:0] d_color_q;
  reg  [   REASON_W-1:0] d_reason_q;
  reg                    d_closed_q;
  reg                    d_tbl_read_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q    <= 1'b0;
      d_admit_q    <= 1'b0;
      d_tbl_read_q <= 1'b0;
    end else begin
      d_valid_q    <= op_admit || op_release;
      d_admit_q    <= op_admit;
      d_tbl_read_q <= tbl_read_issue;
    end
  end

  always @(posedge clk) begin
    d_queue_q  <= op_queue;
    d_handle_q <= s1_handle_q;
    d_len_q    <= s1_len_q;
    d_color_q  <= s1_color_q;
    d_reason_q <= s1_reason_q;
    d_closed_q <= |{queue_closed_hit, sub_closed_hit};
  end

  // ==========================================================================
  // Tables
  // ==========================================================================
  wire [COUNT_W-1:0] qocc_rd_data;
  wire [COUNT_W-1:0] socc_rd_data;
  wire [CFG_W-1:0] qcfg_rd_data;
  wire [SCFG_W-1:0] scfg_rd_data;

  wire occ_wr_en;
  wire [COUNT_W-1:0] qocc_wr_data;
  wire [COUNT_W-1:0] socc_wr_data;
  wire [QUEUE_IDX_W-1:0] d_qindex = d_queue_q[QUEUE_IDX_W-1:0];
  wire [SUB_IDX_W-1:0] d_sindex = d_queue_q[CLASS_IDX_W+:SUB_IDX_W];

  wire tbl_write_fire;
  wire [CFG_W-1:0] qcfg_tbl_data = {
    cfg_tbl_wdata[TE_QENABLE_BIT], cfg_tbl_wdata[TE_QSTATIC_LSB+:COUNT_W]
  };
  wire [SCFG_W-1:0] scfg_tbl_data = {
    cfg_tbl_wdata[TE_GROUP_LSB+:GROUP_IDX_W],
    cfg_tbl_wdata[TE_PRIO_EN_BIT],
    cfg_tbl_wdata[TE_SSTATIC_LSB+:COUNT_W]
  };

  etm_ram #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(COUNT_W)
  ) u_qocc_ram (
      .clk    (clk),
      .rd_en  (op_admit || op_release),
      .rd_addr(op_qindex),
      .rd_data(qocc_rd_data),
      .wr_en  (init_busy_q || occ_wr_en),
      .wr_addr(init_busy_q ? init_index_q[QUEUE_IDX_W-1:0] : d_qindex),
      .wr_data(init_busy_q ? {COUNT_W{1'b0}} : qocc_wr_data)
  );

  etm_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(COUNT_W)
  ) u_socc_ram (
      .clk    (clk),
      .rd_en  (op_admit || op_release),
      .rd_addr(op_sindex),
      .rd_data(socc_rd_data),
      .wr_en  (init_busy_q || occ_wr_en),
      .wr_addr(init_busy_q ? init_index_q[SUB_IDX_W-1:0] : d_sindex),
      .wr_data(init_busy_q ? {COUNT_W{1'b0}} : socc_wr_data)
  );

  etm_ram #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CFG_W)
  ) u_qcfg_ram (
      .clk    (clk),
      .rd_en  (op_admit || (tbl_read_issue && tbl_is_queue)),
      .rd_addr(qcfg_rd_addr),
      .rd_data(qcfg_rd_data),
      .wr_en  (init_busy_q || (tbl_write_fire && tbl_is_queue)),
      .wr_addr(init_busy_q ? init_index_q[QUEUE_IDX_W-1:0] : cfg_tbl_index[QUEUE_IDX_W-1:0]),
      .wr_data(init_busy_q ? {1'b1, STATIC_RESET} : qcfg_tbl_data)
  );

  etm_ram #(
      .DEPTH(NUM_SUBSCRIBERS),
      .WIDTH(SCFG_W)
  ) u_scfg_ram (
      .clk    (clk),
      .rd_en  (op_admit || (tbl_read_issue && tbl_is_sub)),
      .rd_addr(scfg_rd_addr),
      .rd_data(scfg_rd_data),
      .wr_en  (init_busy_q || (tbl_write_fire && tbl_is_sub)),
      .wr_addr(init_busy_q ? init_index_q[SUB_IDX_W-1:0] : cfg_tbl_index[SUB_IDX_W-1:0]),
      .wr_data(init_busy_q ? {{GROUP_IDX_W{1'b0}}, 1'b0, STATIC_RESET} : scfg_tbl_data)
  );

  // ==========================================================================
  // Pool thresholds
  // ==========================================================================
  // Thresholds are registered one cycle ahead of their use. A release in the
  // decision stage now is taken off already, because the next cycle may hold
  // an admission. An admission is never followed by another in the next cycle.
  reg [COUNT_W-1:0] used_q;
  wire rel_now = d_valid_q && !d_admit_q;
  wire [COUNT_W-1:0] used_ahead = used_q - {{(COUNT_W - 1) {1'b0}}, rel_now};
  wire [COUNT_W-1:0] free_ahead = (cfg_pool_size > used_ahead) ? cfg_pool_size - used_ahead :
                                                                {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] normal_limit = (cfg_pool_size > cfg_prio_reserve) ?
                                    cfg_pool_size - cfg_prio_reserve : {COUNT_W{1'b0}};

  reg [COUNT_W-1:0] thr_green_q;
  reg [COUNT_W-1:0] thr_yellow_q;
  reg [COUNT_W-1:0] thr_red_q;
  reg pool_full_normal_q;
  reg pool_full_prio_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_green_q        <= {COUNT_W{1'b0}};
      thr_yellow_q       <= {COUNT_W{1'b0}};
      thr_red_q          <= {COUNT_W{1'b0}};
      pool_full_normal_q <= 1'b1;
      pool_full_prio_q   <= 1'b1;
    end else begin
      thr_green_q        <= free_ahead >> cfg_dyn_shift[3:0];
      thr_yellow_q       <= free_ahead >> cfg_dyn_shift[7:4];
      thr_red_q          <= free_ahead >> cfg_dyn_shift[11:8];
      pool_full_normal_q <= (used_ahead >= normal_limit);
      pool_full_prio_q   <= (used_ahead >= cfg_pool_size);
    end
  end

  // ==========================================================================
  // Decision stage
  // ==========================================================================
  // Occupancy written in the previous cycle is forwarded, because the RAM
  // returns old data when it is read in the cycle of the write.
  reg qfwd_valid_q;
  reg [QUEUE_IDX_W-1:0] qfwd_addr_q;
  reg [COUNT_W-1:0] qfwd_data_q;
  reg sfwd_valid_q;
  reg [SUB_IDX_W-1:0] sfwd_addr_q;
  reg [COUNT_W-1:0] sfwd_data_q;

  wire [COUNT_W-1:0] qocc = (qfwd_valid_q && qfwd_addr_q == d_qindex) ? qfwd_data_q : qocc_rd_data;
  wire [COUNT_W-1:0] socc = (sfwd_valid_q && sfwd_addr_q == d_sindex) ? sfwd_data_q : socc_rd_data;

  wire queue_enable = qcfg_rd_data[COUNT_W];
  wire [COUNT_W-1:0] queue_static = qcfg_rd_data[COUNT_W-1:0];
  wire prio_enable = scfg_rd_data[COUNT_W];
  wire [COUNT_W-1:0] sub_static = scfg_rd_data[COUNT_W-1:0];

  assign d_group = scfg_rd_data[CFG_W+:GROUP_IDX_W];

  wire class_zero;
  generate
    if (CLASS_IDX_W > 0) begin : g_class
      assign class_zero = (d_queue_q[CLASS_IDX_W-1:0] == {CLASS_IDX_W{1'b0}});
    end else begin : g_single_class
      assign class_zero = 1'b1;
    end
  endgenerate

  wire               priority_desc = prio_enable && class_zero;
  wire               pool_full = priority_desc ? pool_full_prio_q : pool_full_normal_q;

  reg  [COUNT_W-1:0] thr_color;
  always @(*) begin
    case (d_color_q)
      COLOR_GREEN:  thr_color = thr_green_q;
      COLOR_YELLOW: thr_color = thr_yellow_q;
      default:      thr_color = thr_red_q;
    endcase
  end

  reg [REASON_W-1:0] d_reason;
  always @(*) begin
    if (d_reason_q != DROP_NONE) begin
      d_reason = d_reason_q;
    end else if (!queue_enable) begin
      d_reason = DROP_QUEUE_DISABLED;
    end else if (d_closed_q || (|group_closed_hit)) begin
      d_reason = DROP_CLOSED;
    end else if (qocc >= queue_static) begin
      d_reason = DROP_QUEUE_STATIC;
    end else if (pool_full) begin
      d_reason = DROP_POOL;
    end else if (qocc >= thr_color) begin
      d_reason = DROP_QUEUE_DYNAMIC;
    end else if (socc >= sub_static) begin
      d_reason = DROP_SUB_STATIC;
    end else if (!dsc_free_valid) begin
      d_reason = DROP_NO_DESCRIPTOR;
    end else begin
      d_reason = DROP_NONE;
    end
  end

  wire d_pass = d_valid_q && d_admit_q && (d_reason == DROP_NONE);

  assign occ_wr_en    = rel_now || d_pass;
  assign qocc_wr_data = rel_now ? qocc - 1'b1 : qocc + 1'b1;
  assign socc_wr_data = rel_now ? socc - 1'b1 : socc + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qfwd_valid_q <= 1'b0;
      sfwd_valid_q <= 1'b0;
    end else begin
      qfwd_valid_q <= occ_wr_en;
      sfwd_valid_q <= occ_wr_en;
    end
  end

  always @(posedge clk) begin
    qfwd_addr_q <= d_qindex;
    qfwd_data_q <= qocc_wr_data;
    sfwd_addr_q <= d_sindex;
    sfwd_data_q <= socc_wr_data;
  end

  // Pool used count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= {COUNT_W{1'b0}};
    end else if (d_pass) begin
      used_q <= used_q + 1'b1;
    end else if (rel_now) begin
      used_q <= used_q - 1'b1;
    end
  end

  assign adm_used_count = used_q;

  // ==========================================================================
  // Outcome stage
  // ==========================================================================
  reg                w_valid_q;
  reg                w_admit_q;
  reg [ QUEUE_W-1:0] w_queue_q;
  reg [HANDLE_W-1:0] w_handle_q;
  reg [   LEN_W-1:0] w_len_q;
  reg [ COLOR_W-1:0] w_color_q;
  reg [REASON_W-1:0] w_reason_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_admit_q <= 1'b0;
    end else begin
      w_valid_q <= d_valid_q && d_admit_q;
      w_admit_q <= d_pass;
    end
  end

  always @(posedge clk) begin
    w_queue_q  <= d_queue_q;
    w_handle_q <= d_handle_q;
    w_len_q    <= d_len_q;
    w_color_q  <= d_color_q;
    w_reason_q <= d_reason;
  end

  // The free descriptor seen in the decision stage stays at the store output
  // until this pop, because admission is its only consumer.
  wire admit_out = w_valid_q && w_admit_q;
  wire drop_out = w_valid_q && !w_admit_q;

  assign adm_alloc        = admit_out;
  assign adm_dsc_wr_valid = admit_out;
  assign adm_dsc_wr_desc  = dsc_free_desc;
  assign adm_dsc_wr_data  = {w_color_q, w_len_q, w_handle_q};
  assign adm_qtb_valid    = admit_out;
  assign adm_qtb_queue    = w_queue_q;
  assign adm_qtb_desc     = dsc_free_desc;
  assign adm_qtb_len      = w_len_q;

  assign adm_evt_valid    = drop_out;
  assign adm_evt_data     = {w_color_q, w_reason_q, w_queue_q};
  assign adm_drop_invalid = drop_out && (w_reason_q == DROP_INVALID_QUEUE);
  assign adm_drop_len     = w_len_q;

  // ==========================================================================
  // Free return
  // ==========================================================================
  wire                  free_empty;
  wire                  free_full;
  wire [FREE_CNT_W-1:0] free_count;

  etm_fifo #(
      .DEPTH(FREE_DEPTH),
      .WIDTH(HANDLE_W)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (drop_out),
      .push_data(w_handle_q),
      .pop      (m_axis_free_tvalid && m_axis_free_tready),
      .pop_data (m_axis_free_tdata),
      .empty    (free_empty),
      .full     (free_full),
      .count    (free_count)
  );

  assign m_axis_free_tvalid = !free_empty;

  // Room for every descriptor already past the handshake
  wire [FREE_CNT_W:0] free_claimed = {1'b0, free_count} +
                                     {{FREE_CNT_W{1'b0}}, d_valid_q && d_admit_q} +
                                     {{FREE_CNT_W{1'b0}}, w_valid_q};

  // When the queue table asks for a scrub gap, no handshake follows the last
  // one for three cycles, so the depth RAM sees a phase without an enqueue.
  reg [1:0] quiet_q;
  reg scrub_gap_q;
  wire scrub_gap = (qtb_adm_hold || scrub_gap_q) && (quiet_q != QUIET_DONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q     <= QUIET_DONE;
      scrub_gap_q <= 1'b0;
    end else begin
      if (enq_fire) begin
        quiet_q <= 2'd0;
      end else if (quiet_q != QUIET_DONE) begin
        quiet_q <= quiet_q + 1'b1;
      end
      scrub_gap_q <= scrub_gap;
    end
  end

  assign s_axis_enq_tready = init_done && !enq_stop && !scrub_gap && !init_busy_q &&
                             !s1_valid_q && (free_claimed < FREE_LIMIT);

  // ==========================================================================
  // Table access
  // ==========================================================================
  reg tbl_guard_q;
  wire tbl_known = tbl_is_queue || tbl_is_sub;
  wire tbl_start = cfg_tbl_valid && !init_busy_q && !tbl_read_wait_q && !d_tbl_read_q &&
                   !adm_tbl_done && !tbl_guard_q;

  assign tbl_write_fire = tbl_start && cfg_tbl_write;

  wire [TBL_DATA_W-1:0] tbl_read_word;
  assign tbl_read_word = tbl_is_queue ?
      ({{(TBL_DATA_W - COUNT_W) {1'b0}}, qcfg_rd_data[COUNT_W-1:0]} << TE_QSTATIC_LSB) |
      ({{(TBL_DATA_W - 1) {1'b0}}, qcfg_rd_data[COUNT_W]} << TE_QENABLE_BIT) :
      ({{(TBL_DATA_W - COUNT_W) {1'b0}}, scfg_rd_data[COUNT_W-1:0]} << TE_SSTATIC_LSB) |
      ({{(TBL_DATA_W - 1) {1'b0}}, scfg_rd_data[COUNT_W]} << TE_PRIO_EN_BIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_read_wait_q <= 1'b0;
      tbl_guard_q     <= 1'b0;
      adm_tbl_done    <= 1'b0;
      adm_tbl_rdata   <= {TBL_DATA_W{1'b0}};
    end else begin
      tbl_guard_q  <= adm_tbl_done;
      adm_tbl_done <= 1'b0;

      if (tbl_start && !cfg_tbl_write && tbl_known) begin
        tbl_read_wait_q <= 1'b1;
      end else if (tbl_read_issue) begin
        tbl_read_wait_q <= 1'b0;
      end

      if (tbl_start && (cfg_tbl_write || !tbl_known)) begin
        adm_tbl_done  <= 1'b1;
        adm_tbl_rdata <= {TBL_DATA_W{1'b0}};
      end else if (d_tbl_read_q) begin
        adm_tbl_done  <= 1'b1;
        adm_tbl_rdata <= tbl_read_word;
      end
    end
  end

  // Status bits for the bound checker and record fields of other units
  wire unused_adm = &{1'b0, rel_full, rel_count, free_full, deq_rel_data, cfg_tbl_index};

endmodule
