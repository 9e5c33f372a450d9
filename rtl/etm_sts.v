// ============================================================================
// etm_sts.v : sent and dropped counters per queue and subscriber
// ============================================================================

module etm_sts (
    clk,
    rst_n,
    deq_rel_valid,
    deq_rel_data,
    adm_evt_valid,
    adm_evt_data,
    adm_drop_len,
    cfg_tbl_valid,
    cfg_tbl_id,
    cfg_tbl_index,
    cfg_tbl_clear,
    sts_tbl_done,
    sts_tbl_rdata,
    sts_init_done
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer NUM_BANKS   = 4;
  localparam integer ENTRY_W     = 128;
  localparam integer INIT_W      = QUEUE_IDX_W + 1;
  localparam integer TBL_INDEX_W = 16;

  // Banks
  localparam integer BANK_QUEUE_SENT = 0;
  localparam integer BANK_QUEUE_DROP = 1;
  localparam integer BANK_SUB_SENT   = 2;
  localparam integer BANK_SUB_DROP   = 3;

  localparam [INIT_W-1:0] INIT_LAST = NUM_QUEUES[INIT_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire deq_rel_valid;
  input wire [FET_W-1:0] deq_rel_data;
  input wire adm_evt_valid;
  input wire [EVT_W-1:0] adm_evt_data;
  input wire [LEN_W-1:0] adm_drop_len;
  input wire cfg_tbl_valid;
  input wire [TBL_ID_W-1:0] cfg_tbl_id;
  input wire [TBL_INDEX_W-1:0] cfg_tbl_index;
  input wire cfg_tbl_clear;
  output reg sts_tbl_done;
  output reg [TBL_DATA_W-1:0] sts_tbl_rdata;
  output wire sts_init_done;

  // ==========================================================================
  // Initialization sweep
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

  assign sts_init_done = !init_busy_q;

  wire [QUEUE_IDX_W-1:0] init_queue = init_index_q[QUEUE_IDX_W-1:0];
  wire [SUB_IDX_W-1:0]   init_sub   = init_index_q[SUB_IDX_W-1:0];

  // ==========================================================================
  // Traffic input registers
  // ==========================================================================
  wire [QUEUE_W-1:0]     rel_queue  = deq_rel_data[DEC_QUEUE_LSB+:QUEUE_W];
  wire [LEN_W-1:0]       rel_len    = deq_rel_data[DEC_LEN_LSB+:LEN_W];
  wire [QUEUE_W-1:0]     drop_queue = adm_evt_data[EVT_QUEUE_LSB+:QUEUE_W];
  wire [REASON_W-1:0]    drop_reason = adm_evt_data[EVT_REASON_LSB+:REASON_W];

  // A drop of an invalid queue number has no counter
  wire drop_counted = adm_evt_valid && (drop_reason != DROP_INVALID_QUEUE);

  reg                   s0_rel_valid;
  reg [QUEUE_IDX_W-1:0] s0_rel_queue;
  reg [LEN_W-1:0]       s0_rel_len;
  reg                   s0_drop_valid;
  reg [QUEUE_IDX_W-1:0] s0_drop_queue;
  reg [LEN_W-1:0]       s0_drop_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_rel_valid  <= 1'b0;
      s0_drop_valid <= 1'b0;
    end else begin
      s0_rel_valid  <= deq_rel_valid;
      s0_drop_valid <= drop_counted;
    end
  end

  always @(posedge clk) begin
    s0_rel_queue  <= rel_queue[QUEUE_IDX_W-1:0];
    s0_rel_len    <= rel_len;
    s0_drop_queue <= drop_queue[QUEUE_IDX_W-1:0];
    s0_drop_len   <= adm_drop_len;
  end

  wire [QUEUE_IDX_W-1:0] rel_sub_wide  = s0_rel_queue >> CLASS_IDX_W;
  wire [QUEUE_IDX_W-1:0] drop_sub_wide = s0_drop_queue >> CLASS_IDX_W;
  wire [SUB_IDX_W-1:0]   s0_rel_sub    = rel_sub_wide[SUB_IDX_W-1:0];
  wire [SUB_IDX_W-1:0]   s0_drop_sub   = drop_sub_wide[SUB_IDX_W-1:0];

  // ==========================================================================
  // Table command
  // ==========================================================================
  // The command waits here for a cycle without traffic in its bank, at most
  // one cycle because traffic comes at most once per slot.
  reg [NUM_BANKS-1:0]   sw_pend_q;
  reg                   sw_busy_q;
  reg [TBL_INDEX_W-1:0] sw_index_q;
  reg                   sw_clear_q;

  wire [NUM_BANKS-1:0] sw_taken;
  wire [NUM_BANKS-1:0] ret_valid;
  wire [ENTRY_W-1:0]   ret_data[0:NUM_BANKS-1];

  reg [NUM_BANKS-1:0] cmd_bank;

  always @(*) begin
    cmd_bank = {NUM_BANKS{1'b0}};
    case (cfg_tbl_id)
      TBL_QUEUE_STATS: cmd_bank[BANK_QUEUE_SENT] = 1'b1;
      TBL_QUEUE_DROPS: cmd_bank[BANK_QUEUE_DROP] = 1'b1;
      TBL_SUB_STATS:   cmd_bank[BANK_SUB_SENT] = 1'b1;
      TBL_SUB_DROPS:   cmd_bank[BANK_SUB_DROP] = 1'b1;
      default:         cmd_bank = {NUM_BANKS{1'b0}};
    endcase
  end

  wire cmd_accept = cfg_tbl_valid && !sw_busy_q && !sts_tbl_done;
  wire ret_any    = |ret_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_pend_q <= {NUM_BANKS{1'b0}};
      sw_busy_q <= 1'b0;
    end else begin
      if (cmd_accept) begin
        sw_pend_q <= cmd_bank;
        sw_busy_q <= (cmd_bank != {NUM_BANKS{1'b0}});
      end else begin
        sw_pend_q <= sw_pend_q & ~sw_taken;
        if (ret_any) begin
          sw_busy_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_accept) begin
      sw_index_q <= cfg_tbl_index;
      sw_clear_q <= cfg_tbl_clear;
    end
  end

  // An unknown table is answered empty at once
  wire unknown_done = cmd_accept && (cmd_bank == {NUM_BANKS{1'b0}});

  reg [ENTRY_W-1:0] ret_merged;
  integer b;

  always @(*) begin
    ret_merged = {ENTRY_W{1'b0}};
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (ret_valid[b]) begin
        ret_merged = ret_merged | ret_data[b];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_tbl_done  <= 1'b0;
      sts_tbl_rdata <= {TBL_DATA_W{1'b0}};
    end else begin
      sts_tbl_done <= ret_any || unknown_done;
      if (ret_any || unknown_done) begin
        sts_tbl_rdata <= ret_merged;
      end
    end
  end

  // ==========================================================================
  // Counter banks
  // ==========================================================================
  etm_sts_bank #(
      .DEPTH(NUM_QUEUES)
  ) u_queue_sent (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_valid(init_busy_q),
      .init_node (init_queue),
      .upd_valid (s0_rel_valid),
      .upd_node  (s0_rel_queue),
      .upd_len   (s0_rel_len),
      .sw_valid  (sw_pend_q[BANK_QUEUE_SENT]),
      .sw_node   (sw_index_q[QUEUE_IDX_W-1:0]),
      .sw_clear  (sw_clear_q),
      .sw_taken  (sw_taken[BANK_QUEUE_SENT]),
      .ret_valid (ret_valid[BANK_QUEUE_SENT]),
      .ret_data  (ret_data[BANK_QUEUE_SENT])
  );

  etm_sts_bank #(
      .DEPTH(NUM_QUEUES)
  ) u_queue_drop (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_valid(init_busy_q),
      .init_node (init_queue),
      .upd_valid (s0_drop_valid),
      .upd_node  (s0_drop_queue),
      .upd_len   (s0_drop_len),
      .sw_valid  (sw_pend_q[BANK_QUEUE_DROP]),
      .sw_node   (sw_index_q[QUEUE_IDX_W-1:0]),
      .sw_clear  (sw_clear_q),
      .sw_taken  (sw_taken[BANK_QUEUE_DROP]),
      .ret_valid (ret_valid[BANK_QUEUE_DROP]),
      .ret_data  (ret_data[BANK_QUEUE_DROP])
  );

  etm_sts_bank #(
      .DEPTH(NUM_SUBSCRIBERS)
  ) u_sub_sent (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_valid(init_busy_q),
      .init_node (init_sub),
      .upd_valid (s0_rel_valid),
      .upd_node  (s0_rel_sub),
      .upd_len   (s0_rel_len),
      .sw_valid  (sw_pend_q[BANK_SUB_SENT]),
      .sw_node   (sw_index_q[SUB_IDX_W-1:0]),
      .sw_clear  (sw_clear_q),
      .sw_taken  (sw_taken[BANK_SUB_SENT]),
      .ret_valid (ret_valid[BANK_SUB_SENT]),
      .ret_data  (ret_data[BANK_SUB_SENT])
  );

  etm_sts_bank #(
      .DEPTH(NUM_SUBSCRIBERS)
  ) u_sub_drop (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_valid(init_busy_q),
      .init_node (init_sub),
      .upd_valid (s0_drop_valid),
      .upd_node  (s0_drop_sub),
      .upd_len   (s0_drop_len),
      .sw_valid  (sw_pend_q[BANK_SUB_DROP]),
      .sw_node   (sw_index_q[SUB_IDX_W-1:0]),
      .sw_clear  (sw_clear_q),
      .sw_taken  (sw_taken[BANK_SUB_DROP]),
      .ret_valid (ret_valid[BANK_SUB_DROP]),
      .ret_data  (ret_data[BANK_SUB_DROP])
  );

  // Record fields other units use
  wire unused_sts = &{1'b0, deq_rel_data, adm_evt_data, rel_queue, drop_queue, cfg_tbl_index,
                      rel_sub_wide, drop_sub_wide, sw_index_q};

endmodule
