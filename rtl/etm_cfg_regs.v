// ============================================================================
// etm_cfg_regs.v : configuration registers, drop events and interrupt
// ============================================================================

module etm_cfg_regs (
    clk,
    rst_n,
    wr_valid,
    wr_addr,
    wr_data,
    wr_strb,
    wr_done,
    wr_error,
    rd_valid,
    rd_addr,
    rd_done,
    rd_error,
    rd_data,
    irq,
    now,
    cfg_enable,
    cfg_mode_100g,
    cfg_max_len,
    cfg_pool_size,
    cfg_prio_reserve,
    cfg_dyn_shift,
    cfg_port_rate,
    cfg_port_burst,
    cfg_port_overhead,
    cfg_port_quantum,
    tbl_start,
    tbl_write,
    tbl_clear,
    tbl_id,
    tbl_index,
    tbl_wdata,
    tbl_busy,
    tbl_done,
    tbl_result,
    tbl_rdata,
    shd_commit_valid,
    shd_commit_level,
    shd_commit_index,
    shd_commit_done,
    shd_commit_error,
    shd_status,
    shd_status_clear,
    shd_error_node,
    init_done,
    fatal,
    ecc_status,
    ecc_clear,
    shd_ecc_level,
    closed_valid,
    closed_index,
    closed_lost,
    closed_lost_clear,
    adm_used_count,
    adm_evt_valid,
    adm_evt_data,
    adm_drop_invalid
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer DATA_W       = 32;
  localparam integer STRB_W       = DATA_W / 8;
  localparam integer RATE_W       = 16;
  localparam integer BURST_W      = 24;
  localparam integer SHIFT_W      = 12;
  localparam integer LOST_W       = 16;
  localparam integer EVENT_DEPTH  = 16;
  localparam integer TBL_INDEX_W  = 16;
  localparam integer TBL_WORDS    = TBL_DATA_W / DATA_W;
  localparam integer TBL_WRITE_BIT = 8;
  localparam integer TBL_CLEAR_BIT = 9;

  // Reset values
  localparam [RATE_W-1:0]     PORT_RATE_RESET     = 16'h07D0;
  localparam [BURST_W-1:0]    PORT_BURST_RESET    = 24'd16384;
  localparam [OVERHEAD_W-1:0] PORT_OVERHEAD_RESET = 8'd20;
  localparam [QUANTUM_W-1:0]  PORT_QUANTUM_RESET  = 16'd256;
  localparam [QUANTUM_W-1:0]  PORT_QUANTUM_MIN    = 16'd256;
  localparam [SHIFT_W-1:0]    DYN_SHIFT_RESET     = 12'h210;

  localparam [DATA_W-1:0] BUILD_VALUE = {
    11'd0,
    DESC_IDX_W[4:0],
    4'd0,
    QUEUES_PER_SUBSCRIBER[3:0],
    3'd0,
    SUB_IDX_W[4:0]
  };

  // Port register block: 0x100 to 0x13F
  localparam integer PORT_SEL_LSB = 6;

  // ECC register block: 0x200 to 0x27F, two words per table. Table 15 is the
  // shadow RAMs (SHD_ECC_COUNT, SHD_ECC_ADDR), whose ECC_ADDR adds the level.
  localparam integer ECC_SEL_LSB = 7;
  localparam integer ECC_TBL_W = 4;
  localparam integer ECC_ADDR_VALID_BIT = 31;
  localparam integer ECC_ADDR_KIND_BIT = 30;
  localparam integer ECC_ADDR_LEVEL_LSB = 28;

  // Closed-node registers: the count word, then one word per list entry
  localparam integer CLOSED_ENTRIES = CLOSED_LEVELS * CLOSED_SLOTS;
  localparam integer CLOSED_ENTRY_W = $clog2(CLOSED_ENTRIES);
  localparam integer CLOSED_PAD = (1 << CLOSED_ENTRY_W) - CLOSED_ENTRIES;
  localparam integer CLOSED_BLOCK_BYTES = 4 * CLOSED_ENTRIES;
  localparam [AXI_ADDR_W-1:0] CLOSED_BLOCK_END = CLOSED_BLOCK_BYTES[AXI_ADDR_W-1:0];
  localparam integer CLOSED_VALID_BIT = 31;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  // Byte offsets within a word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ADDR_W-1:0] wr_addr;
  input wire [AXI_ADDR_W-1:0] rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DATA_W-1:0] wr_data;
  input wire [STRB_W-1:0] wr_strb;
  output reg wr_done;
  output reg wr_error;
  input wire rd_valid;
  output reg rd_done;
  output reg rd_error;
  output reg [DATA_W-1:0] rd_data;
  output reg irq;
  output reg [TIME_W-1:0] now;
  output wire cfg_enable;
  output wire cfg_mode_100g;
  output wire [LEN_W-1:0] cfg_max_len;
  output wire [COUNT_W-1:0] cfg_pool_size;
  output wire [COUNT_W-1:0] cfg_prio_reserve;
  output wire [SHIFT_W-1:0] cfg_dyn_shift;
  output wire [NUM_PORTS*RATE_W-1:0] cfg_port_rate;
  output wire [NUM_PORTS*BURST_W-1:0] cfg_port_burst;
  output wire [NUM_PORTS*OVERHEAD_W-1:0] cfg_port_overhead;
  output wire [NUM_PORTS*QUANTUM_W-1:0] cfg_port_quantum;
  output reg tbl_start;
  output wire tbl_write;
  output wire tbl_clear;
  output wire [TBL_ID_W-1:0] tbl_id;
  output wire [TBL_INDEX_W-1:0] tbl_index;
  output wire [TBL_DATA_W-1:0] tbl_wdata;
  input wire tbl_busy;
  input wire tbl_done;
  input wire [TBL_RESULT_W-1:0] tbl_result;
  input wire [TBL_DATA_W-1:0] tbl_rdata;
  output reg shd_commit_valid;
  output wire [1:0] shd_commit_level;
  output wire [TBL_INDEX_W-1:0] shd_commit_index;
  input wire shd_commit_done;
  input wire shd_commit_error;
  input wire [DATA_W-1:0] shd_status;
  output wire shd_status_clear;
  input wire [SHD_LEVEL_LSB+1:0] shd_error_node;
  input wire init_done;
  input wire fatal;
  input wire [ECC_TABLES*ECC_ST_W-1:0] ecc_status;
  output reg [ECC_TABLES-1:0] ecc_clear;
  // Level of the shadow RAM whose error table 15 (SHD_ECC_ADDR) captured
  input wire [1:0] shd_ecc_level;
  input wire [CLOSED_ENTRIES-1:0] closed_valid;
  input wire [CLOSED_ENTRIES*ECC_ADDR_W-1:0] closed_index;
  input wire [CLOSED_LOST_W-1:0] closed_lost;
  output wire closed_lost_clear;
  input wire [COUNT_W-1:0] adm_used_count;
  input wire adm_evt_valid;
  input wire [EVT_W-1:0] adm_evt_data;
  input wire adm_drop_invalid;

  function automatic [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [STRB_W-1:0] strobe;
    integer b;
    begin
      for (b = 0; b < STRB_W; b = b + 1) begin
        merge[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
      end
    end
  endfunction

  // ==========================================================================
  // Register state
  // ==========================================================================
  reg                   enable_q;
  reg                   mode_100g_q;
  reg [LEN_W-1:0]       max_len_q;
  reg [COUNT_W-1:0]     pool_size_q;
  reg [COUNT_W-1:0]     prio_reserve_q;
  reg [SHIFT_W-1:0]     dyn_shift_q;
  reg [INT_W-1:0]       int_status_q;
  reg [INT_W-1:0]       int_enable_q;
  reg [LOST_W-1:0]      event_lost_q;
  reg [DATA_W-1:0]      drop_invalid_q;
  reg                   tbl_write_q;
  reg                   tbl_clear_q;
  reg [TBL_ID_W-1:0]    tbl_id_q;
  reg [TBL_INDEX_W-1:0] tbl_index_q;
  reg [SHD_LEVEL_LSB+1:0] shd_commit_q;
  reg [DATA_W-1:0]      tbl_data_q      [0:TBL_WORDS-1];
  reg [RATE_W-1:0]      port_rate_q     [0:NUM_PORTS-1];
  reg [BURST_W-1:0]     port_burst_q    [0:NUM_PORTS-1];
  reg [OVERHEAD_W-1:0]  port_overhead_q [0:NUM_PORTS-1];
  reg [QUANTUM_W-1:0]   port_quantum_q  [0:NUM_PORTS-1];
  reg                   init_done_q;
  reg                   fatal_q;

  // ==========================================================================
  // Drop event FIFO
  // ==========================================================================
  wire             event_empty;
  wire             event_full;
  wire [EVT_W-1:0] event_head;
  wire             event_push = adm_evt_valid && !event_full;
  wire             event_lost = adm_evt_valid && event_full;
  wire             event_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  etm_fifo #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH(EVT_W)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (event_push),
      .push_data(adm_evt_data),
      .pop      (event_pop),
      .pop_data (event_head),
      .empty    (event_empty),
      .full     (event_full),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Write decode
  // ==========================================================================
  wire [AXI_ADDR_W-1:0] wr_word      = {wr_addr[AXI_ADDR_W-1:2], 2'b00};
  wire                  wr_port_blk  = (wr_word[AXI_ADDR_W-1:PORT_SEL_LSB] ==
                                        REG_PORT_BASE[AXI_ADDR_W-1:PORT_SEL_LSB]);
  wire [PORT_W-1:0]     wr_port      = wr_word[PORT_SEL_LSB-1-:PORT_W];
  wire [AXI_ADDR_W-1:0] wr_port_reg  = {{(AXI_ADDR_W - 4) {1'b0}}, wr_word[3:0]};
  wire                  wr_ecc_blk   = (wr_word[AXI_ADDR_W-1:ECC_SEL_LSB] ==
                                        REG_ECC_BASE[AXI_ADDR_W-1:ECC_SEL_LSB]);
  wire [ECC_TBL_W-1:0]  wr_ecc_table = wr_word[ECC_SEL_LSB-1-:ECC_TBL_W];
  wire                  wr_ecc_count = (wr_word[2:0] == REG_ECC_COUNT[2:0]);

  // Byte-lane merge of every writable register. Bits above a field are
  // reserved and dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] ctrl_merged     = merge({{(DATA_W - 2) {1'b0}}, mode_100g_q, enable_q},
                                            wr_data, wr_strb);
  wire [DATA_W-1:0] max_len_merged  = merge({{(DATA_W - LEN_W) {1'b0}}, max_len_q}, wr_data, wr_strb);
  wire [DATA_W-1:0] pool_merged     = merge({{(DATA_W - COUNT_W) {1'b0}}, pool_size_q}, wr_data,
                                            wr_strb);
  wire [DATA_W-1:0] reserve_merged  = merge({{(DATA_W - COUNT_W) {1'b0}}, prio_reserve_q}, wr_data,
                                            wr_strb);
  wire [DATA_W-1:0] shift_merged    = merge({{(DATA_W - SHIFT_W) {1'b0}}, dyn_shift_q}, wr_data,
                                            wr_strb);
  wire [DATA_W-1:0] enable_merged   = merge({{(DATA_W - INT_W) {1'b0}}, int_enable_q}, wr_data,
                                            wr_strb);
  wire [DATA_W-1:0] rate_merged     = merge({{(DATA_W - RATE_W) {1'b0}}, port_rate_q[wr_port]},
                                            wr_data, wr_strb);
  wire [DATA_W-1:0] burst_merged    = merge({{(DATA_W - BURST_W) {1'b0}}, port_burst_q[wr_port]},
                                            wr_data, wr_strb);
  wire [DATA_W-1:0] overhead_merged = merge({{(DATA_W - OVERHEAD_W) {1'b0}}, port_overhead_q[wr_port]},
                                            wr_data, wr_strb);
  wire [DATA_W-1:0] quantum_merged  = merge({{(DATA_W - QUANTUM_W) {1'b0}}, port_quantum_q[wr_port]},
                                            wr_data, wr_strb);
  wire [DATA_W-1:0] cmd_merged      = merge({{(DATA_W - TBL_CLEAR_BIT - 1) {1'b0}}, tbl_clear_q,
                                             tbl_write_q,
                                             {(TBL_WRITE_BIT - TBL_ID_W) {1'b0}}, tbl_id_q}, wr_data,
                                            wr_strb);
  wire [DATA_W-1:0] index_merged    = merge({{(DATA_W - TBL_INDEX_W) {1'b0}}, tbl_index_q}, wr_data,
                                            wr_strb);
  /* verilator lint_on UNUSEDSIGNAL */

  wire                  ctrl_refused = (ctrl_merged[1] != mode_100g_q) &&
                                       (enable_q || ctrl_merged[0] ||
                                        (adm_used_count != {COUNT_W{1'b0}}));

  wire                  quantum_refused = (quantum_merged[QUANTUM_W-1:0] < PORT_QUANTUM_MIN);

  reg                   wr_refused;
  reg                   wr_table_cmd;
  reg                   wr_commit;

  always @(*) begin
    wr_refused   = 1'b0;
    wr_table_cmd = 1'b0;
    wr_commit    = 1'b0;
    case (wr_word)
      REG_ID, REG_BUILD, REG_STATUS, REG_EVENT, REG_TIME, REG_TBL_STATUS: wr_refused = 1'b1;
      REG_SHD_ERROR:                                                     wr_refused = 1'b1;
      REG_CTRL:                                                          wr_refused = ctrl_refused;
      REG_MAX_LEN, REG_POOL_SIZE, REG_PRIO_RESERVE, REG_DYN_SHIFT:       wr_refused = 1'b0;
      REG_INT_STATUS, REG_INT_ENABLE, REG_EVENT_LOST, REG_DROP_INVALID:  wr_refused = 1'b0;
      REG_TBL_INDEX, REG_TBL_DATA0, REG_TBL_DATA1:                       wr_refused = 1'b0;
      REG_TBL_DATA2, REG_TBL_DATA3:                                      wr_refused = 1'b0;
      REG_TBL_CMD:                                                       wr_table_cmd = 1'b1;
      REG_SHD_COMMIT:                                                    wr_commit = 1'b1;
      REG_SHD_STATUS:                                                    wr_refused = 1'b0;
      REG_CLOSED_COUNT:                                                  wr_refused = 1'b0;
      default: begin
        if (wr_port_blk) begin
          wr_refused = (wr_port_reg == REG_PORT_QUANTUM) && quantum_refused;
        end else if (wr_ecc_blk) begin
          wr_refused = !wr_ecc_count;
        end else begin
          wr_refused = 1'b1;
        end
      end
    endcase
  end

  wire wr_apply = wr_valid && !wr_refused;

  // ==========================================================================
  // Control and global registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q       <= 1'b0;
      mode_100g_q    <= 1'b0;
      max_len_q      <= DEFAULT_MAX_LEN[LEN_W-1:0];
      pool_size_q    <= NUM_DESCRIPTORS[COUNT_W-1:0];
      prio_reserve_q <= {COUNT_W{1'b0}};
      dyn_shift_q    <= DYN_SHIFT_RESET;
      int_enable_q   <= {INT_W{1'b0}};
    end else if (wr_apply) begin
      if (wr_word == REG_CTRL) begin
        enable_q    <= ctrl_merged[0];
        mode_100g_q <= ctrl_merged[1];
      end
      if (wr_word == REG_MAX_LEN) begin
        max_len_q <= max_len_merged[LEN_W-1:0];
      end
      if (wr_word == REG_POOL_SIZE) begin
        pool_size_q <= pool_merged[COUNT_W-1:0];
      end
      if (wr_word == REG_PRIO_RESERVE) begin
        prio_reserve_q <= reserve_merged[COUNT_W-1:0];
      end
      if (wr_word == REG_DYN_SHIFT) begin
        dyn_shift_q <= shift_merged[SHIFT_W-1:0];
      end
      if (wr_word == REG_INT_ENABLE) begin
        int_enable_q <= enable_merged[INT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Port registers
  // ==========================================================================
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        port_rate_q[p]     <= PORT_RATE_RESET;
        port_burst_q[p]    <= PORT_BURST_RESET;
        port_overhead_q[p] <= PORT_OVERHEAD_RESET;
        port_quantum_q[p]  <= PORT_QUANTUM_RESET;
      end
    end else if (wr_apply && wr_port_blk) begin
      case (wr_port_reg)
        REG_PORT_RATE:     port_rate_q[wr_port] <= rate_merged[RATE_W-1:0];
        REG_PORT_BURST:    port_burst_q[wr_port] <= burst_merged[BURST_W-1:0];
        REG_PORT_OVERHEAD: port_overhead_q[wr_port] <= overhead_merged[OVERHEAD_W-1:0];
        default:           port_quantum_q[wr_port] <= quantum_merged[QUANTUM_W-1:0];
      endcase
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_port
      assign cfg_port_rate[g*RATE_W+:RATE_W]             = port_rate_q[g];
      assign cfg_port_burst[g*BURST_W+:BURST_W]          = port_burst_q[g];
      assign cfg_port_overhead[g*OVERHEAD_W+:OVERHEAD_W] = port_overhead_q[g];
      assign cfg_port_quantum[g*QUANTUM_W+:QUANTUM_W]    = port_quantum_q[g];
    end
  endgenerate

  // ==========================================================================
  // Table command registers
  // ==========================================================================
  wire [1:0]        data_word    = wr_word[3:2];
  wire [DATA_W-1:0] data_merged  = merge(tbl_data_q[data_word], wr_data, wr_strb);
  wire              wr_tbl_data     = (wr_word[AXI_ADDR_W-1:4] == REG_TBL_DATA0[AXI_ADDR_W-1:4]);
  wire              tbl_read_ok     = tbl_done && !tbl_write_q &&
                                      ((tbl_result == TBL_OK) || (tbl_result == TBL_ECC_ERROR));

  integer w;

  // A commit is held until the commit queue takes or refuses it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] commit_merged = merge({{(DATA_W - SHD_LEVEL_LSB - 2) {1'b0}}, shd_commit_q},
                                          wr_data, wr_strb);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_commit_valid <= 1'b0;
      shd_commit_q     <= {(SHD_LEVEL_LSB + 2) {1'b0}};
    end else if (wr_valid && wr_commit) begin
      shd_commit_valid <= 1'b1;
      shd_commit_q     <= commit_merged[SHD_LEVEL_LSB+1:0];
    end else if (shd_commit_done) begin
      shd_commit_valid <= 1'b0;
    end
  end

  assign shd_commit_level = shd_commit_q[SHD_LEVEL_LSB+:2];
  assign shd_commit_index = shd_commit_q[SHD_INDEX_LSB+:TBL_INDEX_W];
  assign shd_status_clear = wr_apply && (wr_word == REG_SHD_STATUS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_start   <= 1'b0;
      tbl_write_q <= 1'b0;
      tbl_clear_q <= 1'b0;
      tbl_id_q    <= {TBL_ID_W{1'b0}};
      tbl_index_q <= {TBL_INDEX_W{1'b0}};
      for (w = 0; w < TBL_WORDS; w = w + 1) begin
        tbl_data_q[w] <= {DATA_W{1'b0}};
      end
    end else begin
      tbl_start <= wr_valid && wr_table_cmd;
      if (wr_valid && wr_table_cmd) begin
        tbl_write_q <= cmd_merged[TBL_WRITE_BIT];
        tbl_clear_q <= cmd_merged[TBL_CLEAR_BIT];
        tbl_id_q    <= cmd_merged[TBL_ID_W-1:0];
      end
      if (wr_apply && (wr_word == REG_TBL_INDEX)) begin
        tbl_index_q <= index_merged[TBL_INDEX_W-1:0];
      end
      if (wr_apply && wr_tbl_data) begin
        tbl_data_q[data_word] <= data_merged;
      end
      if (tbl_read_ok) begin
        for (w = 0; w < TBL_WORDS; w = w + 1) begin
          tbl_data_q[w] <= tbl_rdata[w*DATA_W+:DATA_W];
        end
      end
    end
  end

  assign tbl_write = tbl_write_q;
  assign tbl_clear = tbl_clear_q;
  assign tbl_id    = tbl_id_q;
  assign tbl_index = tbl_index_q;

  generate
    for (g = 0; g < TBL_WORDS; g = g + 1) begin : g_wdata
      assign tbl_wdata[g*DATA_W+:DATA_W] = tbl_data_q[g];
    end
  endgenerate

  // ==========================================================================
  // ECC counter clear
  // ==========================================================================
  // A write of any value to a table's count word clears its counters and
  // its captured address.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_clear <= {ECC_TABLES{1'b0}};
    end else begin
      ecc_clear <= {{(ECC_TABLES - 1) {1'b0}}, wr_apply && wr_ecc_blk} << wr_ecc_table;
    end
  end

  // A write of any value to CLOSED_COUNT clears its lost count
  assign closed_lost_clear = wr_apply && (wr_word == REG_CLOSED_COUNT);

  // ==========================================================================
  // Write response
  // ==========================================================================
  // A table command answers when the sequencer finishes and a commit when
  // the commit queue takes it. No other write can be outstanding meanwhile,
  // so the sources never meet.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done  <= 1'b0;
      wr_error <= 1'b0;
    end else if (tbl_done) begin
      wr_done  <= 1'b1;
      wr_error <= (tbl_result != TBL_OK);
    end else if (shd_commit_done) begin
      wr_done  <= 1'b1;
      wr_error <= shd_commit_error;
    end else begin
      wr_done  <= wr_valid && !wr_table_cmd && !wr_commit;
      wr_error <= wr_refused;
    end
  end

  // ==========================================================================
  // Interrupt status, counters and time
  // ==========================================================================
  reg [ECC_TABLES-1:0] ecc_corr_events;
  reg [ECC_TABLES-1:0] ecc_uncorr_events;
  integer t;

  always @(*) begin
    for (t = 0; t < ECC_TABLES; t = t + 1) begin
      ecc_corr_events[t]   = ecc_status[t*ECC_ST_W+ECC_ST_CORR_EVT];
      ecc_uncorr_events[t] = ecc_status[t*ECC_ST_W+ECC_ST_UNCORR_EVT];
    end
  end

  wire [INT_W-1:0] int_set   = ({{(INT_W - 1) {1'b0}}, event_push} << INT_EVENT) |
                               ({{(INT_W - 1) {1'b0}}, event_lost} << INT_EVENT_LOST) |
                               ({{(INT_W - 1) {1'b0}}, fatal && !fatal_q} << INT_FATAL) |
                               ({{(INT_W - 1) {1'b0}}, |ecc_corr_events} << INT_ECC_CORR) |
                               ({{(INT_W - 1) {1'b0}}, |ecc_uncorr_events} << INT_ECC_UNCORR) |
                               ({{(INT_W - 1) {1'b0}}, init_done && !init_done_q} << INT_INIT_DONE);
  wire [INT_W-1:0] int_clear = (wr_apply && (wr_word == REG_INT_STATUS) && wr_strb[0]) ?
                               wr_data[INT_W-1:0] : {INT_W{1'b0}};
  wire             lost_clear    = wr_apply && (wr_word == REG_EVENT_LOST);
  wire             invalid_clear = wr_apply && (wr_word == REG_DROP_INVALID);

  // A clear in the same cycle as a new count keeps the new count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q    <= 1'b0;
      fatal_q        <= 1'b0;
      int_status_q   <= {INT_W{1'b0}};
      irq            <= 1'b0;
      event_lost_q   <= {LOST_W{1'b0}};
      drop_invalid_q <= {DATA_W{1'b0}};
      now            <= {TIME_W{1'b0}};
    end else begin
      init_done_q  <= init_done;
      fatal_q      <= fatal;
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      irq          <= |(int_status_q & int_enable_q);
      now          <= now + 1'b1;

      if (lost_clear) begin
        event_lost_q <= {{(LOST_W - 1) {1'b0}}, event_lost};
      end else if (event_lost && !(&event_lost_q)) begin
        event_lost_q <= event_lost_q + 1'b1;
      end

      if (invalid_clear) begin
        drop_invalid_q <= {{(DATA_W - 1) {1'b0}}, adm_drop_invalid};
      end else if (adm_drop_invalid && !(&drop_invalid_q)) begin
        drop_invalid_q <= drop_invalid_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read
  // ==========================================================================
  wire [AXI_ADDR_W-1:0] rd_word     = {rd_addr[AXI_ADDR_W-1:2], 2'b00};
  wire                  rd_port_blk = (rd_word[AXI_ADDR_W-1:PORT_SEL_LSB] ==
                                       REG_PORT_BASE[AXI_ADDR_W-1:PORT_SEL_LSB]);
  wire [PORT_W-1:0]     rd_port     = rd_word[PORT_SEL_LSB-1-:PORT_W];
  wire [AXI_ADDR_W-1:0] rd_port_reg = {{(AXI_ADDR_W - 4) {1'b0}}, rd_word[3:0]};
  wire                  rd_ecc_blk  = (rd_word[AXI_ADDR_W-1:ECC_SEL_LSB] ==
                                       REG_ECC_BASE[AXI_ADDR_W-1:ECC_SEL_LSB]);
  wire [ECC_TBL_W-1:0]  rd_ecc_table = rd_word[ECC_SEL_LSB-1-:ECC_TBL_W];
  wire                  rd_ecc_count = (rd_word[2:0] == REG_ECC_COUNT[2:0]);
  wire [ECC_ST_W-1:0]   rd_ecc_status = ecc_status[rd_ecc_table*ECC_ST_W+:ECC_ST_W];
  wire                  rd_ecc_shadow = ({{(DATA_W - ECC_TBL_W) {1'b0}}, rd_ecc_table} ==
                                         ECC_TBL_CFG_SHADOW);
  wire                  drained     = (adm_used_count == {COUNT_W{1'b0}});

  wire [AXI_ADDR_W-1:0] rd_closed_offset = rd_word - REG_CLOSED_NODE;
  wire                  rd_closed_blk    = (rd_word >= REG_CLOSED_NODE) &&
                                           (rd_closed_offset < CLOSED_BLOCK_END);
  wire [CLOSED_ENTRY_W-1:0] rd_closed_entry = rd_closed_offset[2+:CLOSED_ENTRY_W];

  // Padded to a power of two, so the entry select never passes the end
  wire [CLOSED_ENTRIES+CLOSED_PAD-1:0] closed_valid_all = {{CLOSED_PAD{1'b0}}, closed_valid};
  wire [(CLOSED_ENTRIES+CLOSED_PAD)*ECC_ADDR_W-1:0] closed_index_all = {
    {(CLOSED_PAD * ECC_ADDR_W) {1'b0}}, closed_index
  };

  // Listed nodes of each level
  reg [CLOSED_LEVELS*CLOSED_COUNT_W-1:0] closed_listed;
  integer                                level;
  integer                                slot;

  always @(*) begin
    closed_listed = {(CLOSED_LEVELS * CLOSED_COUNT_W) {1'b0}};
    for (level = 0; level < CLOSED_LEVELS; level = level + 1) begin
      for (slot = 0; slot < CLOSED_SLOTS; slot = slot + 1) begin
        closed_listed[level*CLOSED_COUNT_W+:CLOSED_COUNT_W] =
            closed_listed[level*CLOSED_COUNT_W+:CLOSED_COUNT_W] +
            {{(CLOSED_COUNT_W - 1) {1'b0}}, closed_valid[level*CLOSED_SLOTS+slot]};
      end
    end
  end

  assign event_pop = rd_valid && (rd_word == REG_EVENT) && !event_empty;

  reg [DATA_W-1:0] rd_value;
  reg              rd_unmapped;

  always @(*) begin
    rd_value    = {DATA_W{1'b0}};
    rd_unmapped = 1'b0;
    case (rd_word)
      REG_ID:           rd_value = ETM_ID_VALUE;
      REG_BUILD:        rd_value = BUILD_VALUE;
      REG_CTRL:         rd_value[1:0] = {mode_100g_q, enable_q};
      REG_STATUS:       rd_value[3:0] = {enable_q, drained, fatal, init_done};
      REG_MAX_LEN:      rd_value[LEN_W-1:0] = max_len_q;
      REG_POOL_SIZE:    rd_value[COUNT_W-1:0] = pool_size_q;
      REG_PRIO_RESERVE: rd_value[COUNT_W-1:0] = prio_reserve_q;
      REG_DYN_SHIFT:    rd_value[SHIFT_W-1:0] = dyn_shift_q;
      REG_INT_STATUS:   rd_value[INT_W-1:0] = int_status_q;
      REG_INT_ENABLE:   rd_value[INT_W-1:0] = int_enable_q;
      REG_EVENT: begin
        rd_value[EVT_VALID_BIT] = !event_empty;
        rd_value[EVT_W-1:0]     = event_empty ? {EVT_W{1'b0}} : event_head;
      end
      REG_EVENT_LOST:   rd_value[LOST_W-1:0] = event_lost_q;
      REG_DROP_INVALID: rd_value = drop_invalid_q;
      REG_TIME:         rd_value = now;
      REG_TBL_CMD: begin
        rd_value[TBL_WRITE_BIT]  = tbl_write_q;
        rd_value[TBL_CLEAR_BIT]  = tbl_clear_q;
        rd_value[TBL_ID_W-1:0]   = tbl_id_q;
      end
      REG_TBL_INDEX:    rd_value[TBL_INDEX_W-1:0] = tbl_index_q;
      REG_TBL_STATUS:   rd_value[TBL_RESULT_W:0] = {tbl_result, tbl_busy || tbl_start};
      REG_TBL_DATA0:    rd_value = tbl_data_q[0];
      REG_TBL_DATA1:    rd_value = tbl_data_q[1];
      REG_TBL_DATA2:    rd_value = tbl_data_q[2];
      REG_TBL_DATA3:    rd_value = tbl_data_q[3];
      REG_SHD_COMMIT:   rd_value[SHD_LEVEL_LSB+1:0] = shd_commit_q;
      REG_SHD_STATUS:   rd_value = shd_status;
      REG_SHD_ERROR:    rd_value[SHD_LEVEL_LSB+1:0] = shd_error_node;
      REG_CLOSED_COUNT: begin
        rd_value[0+:CLOSED_COUNT_W]                = closed_listed[0+:CLOSED_COUNT_W];
        rd_value[8+:CLOSED_COUNT_W]                = closed_listed[CLOSED_COUNT_W+:CLOSED_COUNT_W];
        rd_value[16+:CLOSED_COUNT_W]               = closed_listed[2*CLOSED_COUNT_W+:CLOSED_COUNT_W];
        rd_value[CLOSED_LOST_LSB+:CLOSED_LOST_W]   = closed_lost;
      end
      default: begin
        if (rd_closed_blk) begin
          if (closed_valid_all[rd_closed_entry]) begin
            rd_value[CLOSED_VALID_BIT] = 1'b1;
            rd_value[ECC_ADDR_W-1:0]   = closed_index_all[rd_closed_entry*ECC_ADDR_W+:ECC_ADDR_W];
          end
        end else if (rd_port_blk) begin
          case (rd_port_reg)
            REG_PORT_RATE:     rd_value[RATE_W-1:0] = port_rate_q[rd_port];
            REG_PORT_BURST:    rd_value[BURST_W-1:0] = port_burst_q[rd_port];
            REG_PORT_OVERHEAD: rd_value[OVERHEAD_W-1:0] = port_overhead_q[rd_port];
            default:           rd_value[QUANTUM_W-1:0] = port_quantum_q[rd_port];
          endcase
        end else if (rd_ecc_blk && rd_ecc_count) begin
          rd_value[2*ECC_COUNT_W-1:0] = {
            rd_ecc_status[ECC_ST_UNCORR_LSB+:ECC_COUNT_W],
            rd_ecc_status[ECC_ST_CORR_LSB+:ECC_COUNT_W]
          };
        end else if (rd_ecc_blk) begin
          rd_value[ECC_ADDR_VALID_BIT] = rd_ecc_status[ECC_ST_VALID_BIT];
          rd_value[ECC_ADDR_KIND_BIT]  = rd_ecc_status[ECC_ST_KIND_BIT];
          rd_value[ECC_ADDR_W-1:0]     = rd_ecc_status[ECC_ST_ADDR_LSB+:ECC_ADDR_W];
          if (rd_ecc_shadow) begin
            rd_value[ECC_ADDR_LEVEL_LSB+:2] = shd_ecc_level;
          end
        end else begin
          rd_unmapped = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done  <= 1'b0;
      rd_error <= 1'b0;
      rd_data  <= {DATA_W{1'b0}};
    end else begin
      rd_done <= rd_valid;
      if (rd_valid) begin
        rd_error <= rd_unmapped;
        rd_data  <= rd_value;
      end
    end
  end

  // ==========================================================================
  // Global outputs
  // ==========================================================================
  assign cfg_enable       = enable_q;
  assign cfg_mode_100g    = mode_100g_q;
  assign cfg_max_len      = max_len_q;
  assign cfg_pool_size    = pool_size_q;
  assign cfg_prio_reserve = prio_reserve_q;
  assign cfg_dyn_shift    = dyn_shift_q;

endmodule
