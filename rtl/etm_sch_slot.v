// ============================================================================
// etm_sch_slot.v : slot phase, stage registers and decision outputs
// ============================================================================

module etm_sch_slot (
    clk,
    rst_n,
    init_done,
    cfg_enable,
    cfg_port_overhead,
    cfg_port_quantum,
    cfg_tbl_index,
    phase,
    init_active,
    init_addr,
    sch_init_done,
    run,
    port_overhead_q,
    port_quantum_q,
    cfg_group_q,
    pick_go,
    head_ne,
    head_list,
    head_sub,
    s1_ne,
    s1_list,
    edit_head,
    qtb_sch_len_valid,
    qtb_sch_len_queue,
    notice_rd_valid,
    notice_rd_sub,
    rel_r1,
    rel_r1_queue,
    rel_rd_valid,
    rel_rd_sub,
    whl_q_wake_valid,
    whl_s_wake_valid,
    whl_s_wake_node,
    wake_room,
    cfg_queue,
    cfg_sub,
    cfg_node,
    sch_whl_q_wake_ready,
    sch_whl_s_wake_ready,
    wq_take,
    ws_take,
    ws_rd_valid,
    ws_rd_sub,
    sel_valid,
    pick_moved,
    pick_dec,
    sch_dec_valid,
    sch_dec_data,
    sch_mon_valid,
    sch_mon_spent,
    sch_mon_data
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam [13:0] INIT_LAST = NUM_SUBSCRIBERS[13:0] - 14'd1;

  input  wire                 clk;
  input  wire                 rst_n;
  input  wire                 init_done;
  input  wire                 cfg_enable;
  input  wire [4*8-1:0]       cfg_port_overhead;
  input  wire [4*16-1:0]      cfg_port_quantum;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [15:0]          cfg_tbl_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot phase and table initialization
  output reg                  phase;
  output reg                  init_active;
  output reg  [13:0]          init_addr;
  output reg                  sch_init_done;
  output wire                 run;

  // Settings taken through a register
  output reg  [4*8-1:0]       port_overhead_q;
  output reg  [4*16-1:0]      port_quantum_q;
  output reg  [8:0]           cfg_group_q;

  // Group list stage
  input  wire                 pick_go;
  input  wire                 head_ne;
  input  wire [1:0]           head_list;
  input  wire [13:0]          head_sub;
  output reg                  s1_ne;
  output reg  [1:0]           s1_list;
  output reg  [13:0]          edit_head;

  // Activation reads
  input  wire                 qtb_sch_len_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [15:0]          qtb_sch_len_queue;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg                  notice_rd_valid;
  output reg  [13:0]          notice_rd_sub;
  input  wire                 rel_r1;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [15:0]          rel_r1_queue;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire                 rel_rd_valid;
  output wire [13:0]          rel_rd_sub;

  // Wake-up acceptance
  input  wire                 whl_q_wake_valid;
  input  wire                 whl_s_wake_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [15:0]          whl_s_wake_node;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                 wake_room;
  input  wire                 cfg_queue;
  input  wire                 cfg_sub;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [15:0]          cfg_node;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire                 sch_whl_q_wake_ready;
  output wire                 sch_whl_s_wake_ready;
  output reg                  wq_take;
  output reg                  ws_take;
  output wire                 ws_rd_valid;
  output wire [13:0]          ws_rd_sub;

  // Decisions and monitor
  input  wire                 sel_valid;
  input  wire                 pick_moved;
  input  wire [DEC_W-1:0]     pick_dec;
  output reg                  sch_dec_valid;
  output reg  [DEC_W-1:0]     sch_dec_data;
  output reg                  sch_mon_valid;
  output reg                  sch_mon_spent;
  output reg  [DEC_W-1:0]     sch_mon_data;

  // ==========================================================================
  // Slot phase and table initialization
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase         <= 1'b0;
      init_active   <= 1'b1;
      init_addr     <= 14'd0;
      sch_init_done <= 1'b0;
    end else begin
      phase <= !phase;
      if (init_active) begin
        init_addr <= init_addr + 1'b1;
        if (init_addr == INIT_LAST) begin
          init_active   <= 1'b0;
          sch_init_done <= 1'b1;
        end
      end
    end
  end

  assign run = init_done && cfg_enable && sch_init_done;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Port overhead and quantum unit are register settings. They are taken
  // through a register, a cycle after the write, to keep them off the
  // decision paths.
  always @(posedge clk) begin
    port_overhead_q <= cfg_port_overhead;
    port_quantum_q  <= cfg_port_quantum;
  end

  // A table command holds its index, so the group number of the access is
  // taken a cycle ahead of its use to keep the group decode off the input.
  always @(posedge clk) begin
    cfg_group_q <= cfg_tbl_index[8:0];
  end

  // ==========================================================================
  // Group list stage
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_ne   <= 1'b0;
      s1_list <= 2'd0;
    end else if (!phase) begin
      s1_ne   <= head_ne && pick_go;
      s1_list <= head_list;
    end
  end

  // Head of the pick edit, as the list engine takes it
  always @(posedge clk) begin
    if (!phase) begin
      edit_head <= head_sub;
    end
  end

  // ==========================================================================
  // Wake-up acceptance
  // ==========================================================================
  // The room flag is registered and set only for phase 0 cycles. A
  // configuration return of the level takes the wake-up path in its slot.
  assign sch_whl_q_wake_ready = wake_room && !cfg_queue;
  assign sch_whl_s_wake_ready = wake_room && !cfg_sub;

  always @(*) begin
    wq_take = whl_q_wake_valid && sch_whl_q_wake_ready;
    ws_take = whl_s_wake_valid && sch_whl_s_wake_ready;
  end

  // ==========================================================================
  // Activation reads
  // ==========================================================================
  // The cache turns a notice into an activation two cycles after it arrives,
  // so the filter reads the notice's subscriber in the cycle between.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_rd_valid <= 1'b0;
    end else begin
      notice_rd_valid <= qtb_sch_len_valid;
    end
  end

  always @(posedge clk) begin
    notice_rd_sub <= {{(14 - SUB_IDX_W) {1'b0}},
                      qtb_sch_len_queue[QUEUE_IDX_W-1-:SUB_IDX_W]};
  end

  // Releases and subscriber wake-ups are read in the cycle before their push,
  // beside the read of the headroom tables.
  assign rel_rd_valid = phase && rel_r1;
  assign rel_rd_sub   = {{(14 - SUB_IDX_W) {1'b0}}, rel_r1_queue[QUEUE_IDX_W-1-:SUB_IDX_W]};
  assign ws_rd_valid  = !phase && (ws_take || cfg_sub);
  assign ws_rd_sub    = {{(14 - SUB_IDX_W) {1'b0}},
                         cfg_sub ? cfg_node[SUB_IDX_W-1:0] : whl_s_wake_node[SUB_IDX_W-1:0]};

  // ==========================================================================
  // Decision and monitor outputs
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_dec_valid <= 1'b0;
      sch_dec_data  <= {DEC_W{1'b0}};
      sch_mon_valid <= 1'b0;
      sch_mon_spent <= 1'b0;
      sch_mon_data  <= {DEC_W{1'b0}};
    end else begin
      sch_dec_valid <= phase && pick_moved;
      sch_mon_valid <= phase && sel_valid;
      sch_mon_spent <= !pick_moved;
      // Each record loads only with its own valid, so synthesis keeps two
      // registers and each can be placed beside its own port
      if (phase && pick_moved) begin
        sch_dec_data <= pick_dec;
      end
      if (phase && sel_valid) begin
        sch_mon_data <= pick_dec;
      end
    end
  end

endmodule
