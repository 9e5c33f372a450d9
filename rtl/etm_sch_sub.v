// ============================================================================
// etm_sch_sub.v : subscriber and queue level of the decision
// ============================================================================

module etm_sch_sub (
    clk,
    rst_n,
    phase,
    init_active,
    init_addr,
    cfg_port_overhead,
    cfg_port_quantum,
    cfg_quantum_next,
    pick_valid,
    pick_ne,
    pick_head,
    pick_list,
    pick_alone,
    pick_port,
    pick_prio,
    pick_group,
    pick_gband,
    pick_gcflag,
    pick_tag,
    pick_append,
    pick_len,
    pick_reading,
    pick_memb,
    pick_moved,
    pick_debit,
    pick_class_debit,
    pick_class,
    pick_dec,
    edit_valid,
    edit_remove,
    move_valid,
    move_list,
    unlink_valid,
    rptr_valid,
    rptr_queue,
    rptr_value,
    rel_valid,
    rel_queue,
    rel_debit,
    rel_hr,
    rel_act_valid,
    rel_act_sub,
    rel_act_prio,
    rel_act_commit,
    rel_act_sdep,
    wq_valid,
    wq_node,
    wq_kind,
    wq_hr,
    ws_valid,
    ws_node,
    ws_kind,
    ws_hr,
    wc_queue,
    wc_sub,
    wc_commit,
    wq_act_valid,
    wq_act_sub,
    wq_act_prio,
    ws_act_valid,
    ws_act_sub,
    ws_act_prio,
    ws_act_live,
    ws_act_peak,
    ws_act_commit,
    aux_rd_en,
    aux_queue,
    aux_scfg,
    aux_sph,
    aux_sch_sign,
    aux_sflight,
    aux_sdep,
    aux_qweight,
    scfg_wr_valid,
    scfg_wr_sub,
    scfg_wr_data,
    qwt_wr_valid,
    qwt_wr_queue,
    qwt_wr_data,
    clamp_valid,
    clamp_level,
    clamp_node,
    clamp_limit,
    clamp_bound,
    clamp_czero,
    copy_ph_wr_en,
    copy_ch_wr_en,
    copy_hr_wr_addr,
    copy_ph_wr_data,
    copy_ch_wr_sign,
    copy_flight_wr_en,
    copy_flight_wr_addr,
    copy_flight_wr_sum,
    copy_dep_wr_en,
    copy_dep_wr_addr,
    copy_dep_wr_data
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer QPS      = QUEUES_PER_SUBSCRIBER;
  localparam integer FLIGHT_W = 30;
  localparam integer SUM_W    = 22;
  localparam integer DEF_W    = DEFICIT_W + 1;
  localparam integer CPICK_W  = DEFICIT_W + 1 + HCACHE_PTR_W;
  localparam integer MARGIN_W = HR_W + 2;
  localparam integer QUANT_W  = WEIGHT_W + QUANTUM_W;

  input  wire                             clk;
  input  wire                             rst_n;
  input  wire                             phase;
  input  wire                             init_active;
  // Subscriber buses are 14 bits wide and smaller builds use the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire  [13:0]                     init_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire  [4*8-1:0]                  cfg_port_overhead;
  input  wire  [4*16-1:0]                 cfg_port_quantum;
  // The units as they will read in the next cycle
  input  wire  [4*16-1:0]                 cfg_quantum_next;

  // Pick: head read in phase 0, compute and write in phase 1
  input  wire                             pick_valid;
  input  wire                             pick_ne;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire  [13:0]                     pick_head;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire  [1:0]                      pick_list;
  input  wire                             pick_alone;
  input  wire  [1:0]                      pick_port;
  input  wire                             pick_prio;
  input  wire  [8:0]                      pick_group;
  input  wire  [1:0]                      pick_gband;
  input  wire                             pick_gcflag;
  input  wire  [6:0]                      pick_tag;
  input  wire  [8*HCACHE_APPEND_W-1:0]    pick_append;
  input  wire  [8*HCACHE_DEPTH*LEN_W-1:0] pick_len;
  input  wire  [7:0]                      pick_reading;
  input  wire  [2:0]                      pick_memb;
  output wire pick_moved;
  output wire [14:0]                     pick_debit;
  output wire [8*DEBIT_W-1:0]            pick_class_debit;
  output wire [2:0]                      pick_class;
  output wire [86:0]                     pick_dec;
  output wire edit_valid;
  output wire edit_remove;
  output wire move_valid;
  output wire [1:0]                      move_list;
  output wire                            unlink_valid;
  output wire rptr_valid;
  output wire [15:0]                     rptr_queue;
  output wire [HCACHE_PTR_W-1:0]         rptr_value;

  // Release: reads in phase 1, writes in phase 0
  input  wire                             rel_valid;
  input  wire  [15:0]                     rel_queue;
  input  wire  [14:0]                     rel_debit;
  input  wire  [4*26-1:0]                 rel_hr;
  output reg  rel_act_valid;
  output wire [13:0]                     rel_act_sub;
  output wire rel_act_prio;
  output wire                            rel_act_commit;
  output wire [33:0]                     rel_act_sdep;

  // Wake-ups: reads in phase 0, writes in phase 1
  input  wire                             wq_valid;
  input  wire  [15:0]                     wq_node;
  input  wire                             wq_kind;
  input  wire  [25:0]                     wq_hr;
  input  wire                             ws_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Subscriber numbers use the low bits of the node field
  input  wire  [15:0]                     ws_node;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire                             ws_kind;
  input  wire  [25:0]                     ws_hr;

  // A configuration return on the wake-up path carries P_h in the wake-up's
  // headroom and C_h beside it, and writes both whatever is in flight.
  input  wire                             wc_queue;
  input  wire                             wc_sub;
  input  wire  [25:0]                     wc_commit;
  output reg  wq_act_valid;
  output wire [13:0]                     wq_act_sub;
  output wire wq_act_prio;
  output reg  ws_act_valid;
  output wire [13:0]                     ws_act_sub;
  output wire ws_act_prio;
  output wire                            ws_act_live;
  output wire                            ws_act_peak;
  output wire                            ws_act_commit;

  // Activation and table access: reads in phase 1, writes in phase 0
  input  wire                             aux_rd_en;
  input  wire  [15:0]                     aux_queue;
  output wire [25:0]                     aux_scfg;
  output wire [25:0]                     aux_sph;
  output wire aux_sch_sign;
  output wire [29:0]                     aux_sflight;
  output wire [33:0]                     aux_sdep;
  output wire [7:0]                      aux_qweight;
  input  wire                             scfg_wr_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire  [13:0]                     scfg_wr_sub;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire  [25:0]                     scfg_wr_data;
  input  wire                             qwt_wr_valid;
  input  wire  [15:0]                     qwt_wr_queue;
  input  wire  [7:0]                      qwt_wr_data;

  // Pending rate write
  input  wire                             clamp_valid;
  input  wire  [1:0]                      clamp_level;
  input  wire  [15:0]                     clamp_node;
  input  wire                             clamp_limit;
  input  wire  [HR_W-1:0]                 clamp_bound;
  input  wire                             clamp_czero;

  // Writes of the subscriber state that the second activation reads
  output wire                             copy_ph_wr_en;
  output wire                             copy_ch_wr_en;
  output wire [SUB_IDX_W-1:0]             copy_hr_wr_addr;
  output wire [25:0]                      copy_ph_wr_data;
  output wire                             copy_ch_wr_sign;
  output wire                             copy_flight_wr_en;
  output wire [SUB_IDX_W-1:0]             copy_flight_wr_addr;
  output wire [21:0]                      copy_flight_wr_sum;
  output wire                             copy_dep_wr_en;
  output wire [SUB_IDX_W-1:0]             copy_dep_wr_addr;
  output wire [33:0]                      copy_dep_wr_data;

  // ==========================================================================
  // Port use per slot
  // ==========================================================================
  // The pick reads every RAM in phase 0 and writes in phase 1. The second
  // read and write of each RAM serve one other client:
  //
  //   RAM            Phase 1 read      Phase 0 write     Phase 1 write
  //   sub config     activation/table  table             -
  //   sub flight     release           release           pick
  //   sub flight cp  activation/table  release           pick
  //   sub headroom   release           release           wake-up
  //   sub hr. copy   activation/table  release           wake-up
  //   sub deficit    -                 activation        pick
  //   sub pointers   -                 -                 pick
  //   sub departures activation/table  -                 pick
  //   sub dep. copy  release           -                 pick
  //   sub prio en.   release           table             -
  //   sub prio en. q -                 table             -
  //   queue pick     -                 -                 pick
  //   queue flight   release           release           pick
  //   queue fl. copy wake-up (phase 0) release           pick
  //   queue headroom release           release           wake-up
  //   queue weight   table             table             -
  //
  // The wake-up reads its flight and headroom copies in phase 0 beside the
  // pick, and both priority enable copies in phase 0 as well. The release
  // filter reads the departures copy in phase 1.

  // ==========================================================================
  // Addresses
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SUB_IDX_W-1:0] sub_of(input [15:0] queue);
    sub_of = queue[QUEUE_IDX_W-1-:SUB_IDX_W];
  endfunction

  function automatic [CLASS_W-1:0] class_of(input [15:0] queue);
    if (CLASS_IDX_W > 0) begin
      class_of = queue[CLASS_W-1:0];
    end else begin
      class_of = {CLASS_W{1'b0}};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SUB_IDX_W-1:0] head_sub = pick_head[SUB_IDX_W-1:0];
  wire                 pick_rd  = !phase && pick_valid;
  wire [SUB_IDX_W-1:0] rel_sub  = sub_of(rel_queue);
  wire [CLASS_W-1:0]   rel_cls  = class_of(rel_queue);
  wire [SUB_IDX_W-1:0] aux_sub  = sub_of(aux_queue);
  wire [CLASS_W-1:0]   aux_cls  = class_of(aux_queue);
  wire [SUB_IDX_W-1:0] rd_sub   = phase ? rel_sub : head_sub;
  wire                 rel_rd   = phase && rel_valid;

  reg                  rel_q;
  reg  [15:0]          rel_queue_q;
  reg  [14:0]          rel_debit_q;
  reg  [4*HR_W-1:0]    rel_hr_q;
  reg                  wq_q;
  reg  [15:0]          wq_node_q;
  reg                  wq_kind_q;
  reg  [HR_W-1:0]      wq_hr_q;
  reg                  ws_q;
  reg  [SUB_IDX_W-1:0] ws_node_q;
  reg                  ws_kind_q;
  reg  [HR_W-1:0]      ws_hr_q;
  reg                  wcq_q;
  reg                  wcs_q;
  reg  [HR_W-1:0]      wc_commit_q;
  reg  [SUB_IDX_W-1:0] head_q;

  // ==========================================================================
  // Clamp of the head subscriber and its queues (phase 0)
  // ==========================================================================
  reg        clamp_s_peak;
  reg        clamp_s_czero;
  reg  [7:0] clamp_q_peak;
  reg  [7:0] clamp_q_czero;
  reg  [7:0] clamp_q_hit;
  integer    cls;

  wire clamp_s_hit = clamp_valid && (clamp_level == LEVEL_SUB) &&
                     (clamp_node[SUB_IDX_W-1:0] == head_sub);

  always @(*) begin
    clamp_q_hit = 8'd0;
    for (cls = 0; cls < QPS; cls = cls + 1) begin
      clamp_q_hit[cls] = clamp_valid && (clamp_level == LEVEL_QUEUE) &&
                         (sub_of(clamp_node) == head_sub) &&
                         (class_of(clamp_node) == cls[CLASS_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!phase) begin
      clamp_s_peak  <= clamp_s_hit && clamp_limit;
      clamp_s_czero <= clamp_s_hit && clamp_czero;
      clamp_q_peak  <= clamp_q_hit & {8{clamp_limit}};
      clamp_q_czero <= clamp_q_hit & {8{clamp_czero}};
    end
  end

  wire [SUB_IDX_W-1:0] wr_rel_sub = sub_of(rel_queue_q);
  wire [CLASS_W-1:0]   wr_rel_cls = class_of(rel_queue_q);
  wire [SUB_IDX_W-1:0] init_sub   = init_addr[SUB_IDX_W-1:0];

  // ==========================================================================
  // Subscriber RAMs
  // ==========================================================================
  wire [25:0]         scfg_rd;
  wire [FLIGHT_W-1:0] sflight_rd;
  wire [HR_W-1:0]     sph_rd;
  wire [HR_W-1:0]     sch_rd;
  wire [HR_W-1:0]     sphx_rd;
  wire [HR_W-1:0]     schx_rd;
  wire [DEF_W-1:0]    sdef_rd;
  wire [5:0]          sptr_rd;
  wire [33:0]         sdep_rd;
  wire [FLIGHT_W-1:0] sflightx_rd;

  wire                s_wr;
  wire [FLIGHT_W-1:0] sflight_new;
  wire                sdef_wr;
  wire [DEF_W-1:0]    sdef_new;
  wire [5:0]          sptr_new;
  reg                 sptr_wr_q;
  reg  [5:0]          sptr_new_q;
  wire [33:0]         sdep_new;
  reg                 rel_wr;
  reg  [FLIGHT_W-1:0] rel_sflight_new;
  reg  [FLIGHT_W-1:0] rel_qflight_new;
  reg                 ws_wr;
  reg                 wq_wr;
  wire                spen_rd;
  wire                spen_q_rd;

  etm_sch_sub_ram u_sub_ram (
      .clk                  (clk),
      .phase                (phase),
      .init_active          (init_active),
      .init_sub             (init_sub),
      .pick_rd              (pick_rd),
      .head_sub             (head_sub),
      .head_q               (head_q),
      .rd_sub               (rd_sub),
      .rel_rd               (rel_rd),
      .rel_sub              (rel_sub),
      .wr_rel_sub           (wr_rel_sub),
      .aux_rd_en            (aux_rd_en),
      .aux_sub              (aux_sub),
      .ws_valid             (ws_valid),
      .ws_sub               (ws_node[SUB_IDX_W-1:0]),
      .wq_valid             (wq_valid),
      .wq_sub               (sub_of(wq_node)),
      .scfg_wr_valid        (scfg_wr_valid),
      .scfg_wr_sub          (scfg_wr_sub[SUB_IDX_W-1:0]),
      .scfg_wr_data         (scfg_wr_data),
      .pick_moved           (pick_moved),
      .sflight_new          (sflight_new),
      .sdef_wr              (sdef_wr),
      .sdef_new             (sdef_new),
      .sptr_wr_q            (sptr_wr_q),
      .sptr_new_q           (sptr_new_q),
      .sdep_new             (sdep_new),
      .rel_wr               (rel_wr),
      .rel_sflight_new      (rel_sflight_new),
      .rel_sph              (rel_hr_q[2*HR_W+:HR_W]),
      .rel_sch              (rel_hr_q[3*HR_W+:HR_W]),
      .ws_wr                (ws_wr),
      .ws_kind_q            (ws_kind_q),
      .ws_node_q            (ws_node_q),
      .ws_hr_q              (ws_hr_q),
      .ws_cfg_q             (wcs_q),
      .ws_commit_q          (wc_commit_q),
      .scfg_rd              (scfg_rd),
      .sflight_rd           (sflight_rd),
      .sph_rd               (sph_rd),
      .sch_rd               (sch_rd),
      .sphx_rd              (sphx_rd),
      .schx_rd              (schx_rd),
      .sdef_rd              (sdef_rd),
      .sptr_rd              (sptr_rd),
      .sdep_rd              (sdep_rd),
      .sflightx_rd          (sflightx_rd),
      .rel_act_sdep         (rel_act_sdep),
      .spen_rd              (spen_rd),
      .spen_q_rd            (spen_q_rd),
      .copy_ph_wr_en        (copy_ph_wr_en),
      .copy_ch_wr_en        (copy_ch_wr_en),
      .copy_hr_wr_addr      (copy_hr_wr_addr),
      .copy_ph_wr_data      (copy_ph_wr_data),
      .copy_ch_wr_sign      (copy_ch_wr_sign),
      .copy_flight_wr_en    (copy_flight_wr_en),
      .copy_flight_wr_addr  (copy_flight_wr_addr),
      .copy_flight_wr_sum   (copy_flight_wr_sum),
      .copy_dep_wr_en       (copy_dep_wr_en),
      .copy_dep_wr_addr     (copy_dep_wr_addr),
      .copy_dep_wr_data     (copy_dep_wr_data)
  );

  assign rel_act_prio = spen_rd;
  assign ws_act_prio  = spen_rd;
  assign wq_act_prio  = spen_q_rd;

  assign aux_scfg    = scfg_rd;
  assign aux_sph     = sphx_rd;
  assign aux_sch_sign = schx_rd[HR_W-1];
  assign aux_sflight = sflightx_rd;
  assign aux_sdep    = sdep_rd;

  // ==========================================================================
  // Queue RAMs, one bank per class
  // ==========================================================================
  wire [CPICK_W-1:0]  cpick_rd   [0:QPS-1];
  wire [FLIGHT_W-1:0] qflight_rd [0:QPS-1];
  wire [FLIGHT_W-1:0] qflightx_rd[0:QPS-1];
  wire [HR_W-1:0]     qph_rd     [0:QPS-1];
  wire [HR_W-1:0]     qch_rd     [0:QPS-1];
  wire [7:0]          qwt_rd     [0:QPS-1];

  wire                q_wr;
  wire [CLASS_W-1:0]  q_cls;
  wire                cpick_wr;
  wire [CLASS_W-1:0]  cpick_cls;
  wire [CPICK_W-1:0]  cpick_new;
  reg                 cpick_wr_q;
  reg  [CLASS_W-1:0]  cpick_cls_q;
  reg  [CPICK_W-1:0]  cpick_new_q;
  wire                cpick_wrap;
  wire [QUANT_W-1:0]  cpick_quantum;
  reg                 cpick_wrap_q;
  reg  [QUANT_W-1:0]  cpick_quantum_q;
  wire [CPICK_W-1:0]  cpick_data;
  wire [FLIGHT_W-1:0] qflight_new;

  wire [QPS*CPICK_W-1:0]  cpick_all;
  wire [QPS*FLIGHT_W-1:0] qflight_all;
  wire [QPS*HR_W-1:0]     qph_all;
  wire [QPS*HR_W-1:0]     qch_all;
  wire [QPS*WEIGHT_W-1:0] qwt_all;

  genvar c;
  generate
    for (c = 0; c < QPS; c = c + 1) begin : g_bank
      wire wq_here = wq_wr && class_of(wq_node_q) == c;
      wire rel_here = rel_wr && wr_rel_cls == c;

      etm_sch_queue u_queue (
          .clk        (clk),
          .init_active(init_active),
          .init_sub   (init_sub),
          .pick_rd    (pick_rd),
          .pick_sub   (head_sub),
          .pick_wr_sub(head_q),
          .rd_sub     (rd_sub),
          .rel_rd     (rel_rd && rel_cls == c),
          .fl_wr_en   (init_active || (phase ? (q_wr && q_cls == c) : rel_here)),
          .fl_wr_addr (init_active ? init_sub : (phase ? head_q : wr_rel_sub)),
          .fl_wr_data (init_active ? {FLIGHT_W{1'b0}} : (phase ? qflight_new : rel_qflight_new)),
          .cpick_wr   (cpick_wr_q && cpick_cls_q == c),
          .cpick_new  (cpick_data),
          .ph_wr_en   (init_active || (phase ? (wq_here && (wq_kind_q == WAKE_PEAK || wcq_q)) :
                                                   rel_here)),
          .ch_wr_en   (init_active || (phase ? (wq_here && (wq_kind_q != WAKE_PEAK || wcq_q)) :
                                                   rel_here)),
          .h_wr_addr  (init_active ? init_sub : (phase ? sub_of(wq_node_q) : wr_rel_sub)),
          .ph_wr_data (init_active ? {HR_W{1'b0}} : (phase ? wq_hr_q : rel_hr_q[0+:HR_W])),
          .ch_wr_data (init_active ? {HR_W{1'b1}} :
                       (phase ? (wcq_q ? wc_commit_q : wq_hr_q) : rel_hr_q[HR_W+:HR_W])),
          .wake_rd    (!phase && wq_valid && class_of(wq_node) == c),
          .wake_sub   (sub_of(wq_node)),
          .aux_rd     (phase && aux_rd_en && aux_cls == c),
          .aux_sub    (aux_sub),
          .qwt_wr     (!phase && qwt_wr_valid && class_of(qwt_wr_queue) == c),
          .qwt_wr_sub (sub_of(qwt_wr_queue)),
          .qwt_wr_data(qwt_wr_data),
          .cpick_rd   (cpick_rd[c]),
          .qflight_rd (qflight_rd[c]),
          .qflightx_rd(qflightx_rd[c]),
          .qph_rd     (qph_rd[c]),
          .qch_rd     (qch_rd[c]),
          .qwt_rd     (qwt_rd[c])
      );

      assign cpick_all[c*CPICK_W+:CPICK_W]     = cpick_rd[c];
      assign qflight_all[c*FLIGHT_W+:FLIGHT_W] = qflight_rd[c];
      assign qph_all[c*HR_W+:HR_W]             = qph_rd[c];
      assign qch_all[c*HR_W+:HR_W]             = qch_rd[c];
      assign qwt_all[c*WEIGHT_W+:WEIGHT_W]     = qwt_rd[c];
    end
  endgenerate

  // The one-queue build has a single bank and no class to select
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CLASS_W-1:0] aux_cls_q;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    if (phase) begin
      aux_cls_q <= aux_cls;
    end
  end
  // Class banks of the release and the table read. A single bank is named
  // directly, because a one-bit class would index past the end of it.
  wire [HR_W-1:0]     rel_qph;
  wire [FLIGHT_W-1:0] rel_qflight;

  generate
    if (QPS > 1) begin : g_bank_sel
      assign rel_qph     = qph_rd[wr_rel_cls];
      assign rel_qflight = qflight_rd[wr_rel_cls];
      assign aux_qweight = qwt_rd[aux_cls_q];
    end else begin : g_bank_one
      assign rel_qph     = qph_rd[0];
      assign rel_qflight = qflight_rd[0];
      assign aux_qweight = qwt_rd[0];
    end
  endgenerate

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_q <= 1'b0;
      wq_q  <= 1'b0;
      ws_q  <= 1'b0;
      wcq_q <= 1'b0;
      wcs_q <= 1'b0;
    end else begin
      rel_q <= rel_rd;
      wq_q  <= !phase && wq_valid;
      ws_q  <= !phase && ws_valid;
      wcq_q <= !phase && wc_queue;
      wcs_q <= !phase && wc_sub;
    end
  end

  always @(posedge clk) begin
    if (phase) begin
      rel_queue_q <= rel_queue;
      rel_debit_q <= rel_debit;
      rel_hr_q    <= rel_hr;
    end else begin
      head_q    <= head_sub;
      wq_node_q <= wq_node;
      wq_kind_q <= wq_kind;
      wq_hr_q   <= wq_hr;
      ws_node_q <= ws_node[SUB_IDX_W-1:0];
      ws_kind_q <= ws_kind;
      ws_hr_q   <= ws_hr;
      wc_commit_q <= wc_commit;
    end
  end

  // ==========================================================================
  // Quantum multiples (phase 0)
  // ==========================================================================
  // The multiples of the pick's unit by every nibble are formed in phase 0
  // from the unit that phase 1 reads, so a quantum in the pick is two table
  // reads and no product.
  localparam integer MULTIPLE_W = QUANTUM_W + 4;

  wire [QUANTUM_W-1:0]     unit_next = cfg_quantum_next[pick_port*QUANTUM_W+:QUANTUM_W];
  reg  [16*MULTIPLE_W-1:0] unit_multiples;
  integer                  nibble;

  always @(posedge clk) begin
    if (!phase) begin
      for (nibble = 0; nibble < 16; nibble = nibble + 1) begin
        unit_multiples[nibble*MULTIPLE_W+:MULTIPLE_W] <=
            {{(MULTIPLE_W - QUANTUM_W) {1'b0}}, unit_next} * nibble[3:0];
      end
    end
  end

  // ==========================================================================
  // Pick compute (phase 1)
  // ==========================================================================
  etm_sch_pick u_pick (
      .phase            (phase),
      .cfg_port_overhead(cfg_port_overhead),
      .cfg_port_quantum (cfg_port_quantum),
      .unit_multiples   (unit_multiples),
      .pick_valid       (pick_valid),
      .pick_ne          (pick_ne),
      .pick_sub         (head_q),
      .pick_list        (pick_list),
      .pick_alone       (pick_alone),
      .pick_port        (pick_port),
      .pick_prio        (pick_prio),
      .pick_group       (pick_group),
      .pick_gband       (pick_gband),
      .pick_gcflag      (pick_gcflag),
      .pick_tag         (pick_tag),
      .pick_append      (pick_append),
      .pick_len         (pick_len),
      .pick_reading     (pick_reading),
      .pick_memb        (pick_memb),
      .scfg_rd          (scfg_rd),
      .sflight_rd       (sflight_rd),
      .sph_rd           (sph_rd),
      .sch_rd           (sch_rd),
      .sdef_rd          (sdef_rd),
      .sptr_rd          (sptr_rd),
      .sdep_rd          (sdep_rd),
      .cpick_rd         (cpick_all),
      .qflight_rd       (qflight_all),
      .qph_rd           (qph_all),
      .qch_rd           (qch_all),
      .qwt_rd           (qwt_all),
      .clamp_s_peak     (clamp_s_peak),
      .clamp_s_czero    (clamp_s_czero),
      .clamp_q_peak     (clamp_q_peak),
      .clamp_q_czero    (clamp_q_czero),
      .clamp_bound      (clamp_bound),
      .pick_moved       (pick_moved),
      .pick_debit       (pick_debit),
      .pick_class_debit (pick_class_debit),
      .pick_class       (pick_class),
      .pick_dec         (pick_dec),
      .edit_valid       (edit_valid),
      .edit_remove      (edit_remove),
      .move_valid       (move_valid),
      .move_list        (move_list),
      .unlink_valid     (unlink_valid),
      .rptr_valid       (rptr_valid),
      .rptr_queue       (rptr_queue),
      .rptr_value       (rptr_value),
      .s_wr             (s_wr),
      .sflight_new      (sflight_new),
      .sdef_wr          (sdef_wr),
      .sdef_new         (sdef_new),
      .sptr_new         (sptr_new),
      .sdep_new         (sdep_new),
      .q_wr             (q_wr),
      .q_cls            (q_cls),
      .qflight_new      (qflight_new),
      .cpick_wr         (cpick_wr),
      .cpick_cls        (cpick_cls),
      .cpick_new        (cpick_new),
      .cpick_wrap       (cpick_wrap),
      .cpick_quantum    (cpick_quantum)
  );

  // ==========================================================================
  // Late pick writes
  // ==========================================================================
  // Pointers and queue deficits are written in the phase 0 after the pick,
  // on a write port that is free then. A pick of the same subscriber reads
  // them in that cycle through the write forwarding of the RAM wrapper.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sptr_wr_q  <= 1'b0;
      cpick_wr_q <= 1'b0;
    end else begin
      sptr_wr_q  <= phase && s_wr;
      cpick_wr_q <= phase && cpick_wr;
    end
  end

  always @(posedge clk) begin
    sptr_new_q  <= sptr_new;
    cpick_cls_q <= cpick_cls;
    cpick_new_q <= cpick_new;
    cpick_wrap_q       <= cpick_wrap;
    cpick_quantum_q    <= cpick_quantum;
  end

  // Raise by whole quanta
  // A class served as the only excess candidate owes no turn, so its
  // deficit after the debit is brought into (0, Q] here, one cycle after the
  // pick. The remainder of the debt by Q is restored two quotient bits at a
  // time, each step trying Q, 2Q and 3Q at its weight at once, so four steps
  // cover up to 255 quanta. A lowered deficit is above -2^16, because a turn
  // leaves it above Q less one debit. 3Q is added from Q beside the
  // negation of the deficit.
  wire [QUANT_W-1:0] raise_quantum  = cpick_quantum_q;
  wire [QUANT_W+1:0] raise_quantum3 = {2'b00, cpick_quantum_q} + {1'b0, cpick_quantum_q, 1'b0};
  wire [16:0]        raise_debt     = 17'd0 - cpick_new_q[16:0];

  function automatic [QUANT_W-1:0] raise_left(input [16:0] debt, input [QUANT_W-1:0] quantum,
                                              input [QUANT_W+1:0] quantum3);
    integer           step;
    reg [16:0]        rest;
    reg [QUANT_W+7:0] rest_x;
    reg [QUANT_W+7:0] part1;
    reg [QUANT_W+7:0] part2;
    reg [QUANT_W+7:0] part3;
    begin
      rest = debt;
      for (step = 3; step >= 0; step = step - 1) begin
        rest_x = {{(QUANT_W - 9) {1'b0}}, rest};
        part1  = {8'd0, quantum} << (2 * step);
        part2  = {8'd0, quantum} << (2 * step + 1);
        part3  = {6'd0, quantum3} << (2 * step);
        if (rest_x >= part3) begin
          rest = rest - part3[16:0];
        end else if (rest_x >= part2) begin
          rest = rest - part2[16:0];
        end else if (rest_x >= part1) begin
          rest = rest - part1[16:0];
        end
      end
      raise_left = quantum - {{(QUANT_W - 17) {1'b0}}, rest};
    end
  endfunction

  wire [DEFICIT_W-1:0] cpick_after  = cpick_new_q[DEFICIT_W-1:0];
  wire                 cpick_above  = !cpick_after[DEFICIT_W-1] && (cpick_after != 0);
  wire [DEFICIT_W-1:0] cpick_raised = cpick_above ? cpick_after :
                                      {{(DEFICIT_W - QUANT_W) {1'b0}},
                                       raise_left(raise_debt, raise_quantum, raise_quantum3)};

  assign cpick_data = cpick_wrap_q ?
                      {cpick_new_q[CPICK_W-1-:HCACHE_PTR_W], cpick_new_q[DEFICIT_W], cpick_raised} :
                      cpick_new_q;

  // ==========================================================================
  // Release compute (phase 0)
  // ==========================================================================
  wire signed [MARGIN_W-1:0] rel_s_old = $signed({{2{sph_rd[HR_W-1]}}, sph_rd}) -
                                         $signed({6'd0, sflight_rd[SUM_W-1:0]});
  wire signed [MARGIN_W-1:0] rel_q_old =
      $signed({{2{rel_qph[HR_W-1]}}, rel_qph}) - $signed({6'd0, rel_qflight[SUM_W-1:0]});
  wire [SUM_W-1:0] rel_s_sum = sflight_rd[SUM_W-1:0] - {7'd0, rel_debit_q};
  wire [SUM_W-1:0] rel_q_sum = rel_qflight[SUM_W-1:0] - {7'd0, rel_debit_q};
  wire [HR_W-1:0]  hr_qp     = rel_hr_q[0+:HR_W];
  wire [HR_W-1:0]  hr_sp     = rel_hr_q[2*HR_W+:HR_W];
  wire [HR_W-1:0]  hr_sc     = rel_hr_q[3*HR_W+:HR_W];
  wire signed [MARGIN_W-1:0] rel_s_new = $signed({{2{hr_sp[HR_W-1]}}, hr_sp}) -
                                         $signed({6'd0, rel_s_sum});
  wire signed [MARGIN_W-1:0] rel_q_new = $signed({{2{hr_qp[HR_W-1]}}, hr_qp}) -
                                         $signed({6'd0, rel_q_sum});

  always @(*) begin
    rel_wr          = !phase && rel_q;
    rel_sflight_new = {sflight_rd[FLIGHT_W-1-:8] - 8'd1, rel_s_sum};
    rel_qflight_new = {rel_qflight[FLIGHT_W-1-:8] - 8'd1, rel_q_sum};
    rel_act_valid   = rel_wr && !rel_s_new[MARGIN_W-1] && !rel_q_new[MARGIN_W-1] &&
                      (rel_s_old[MARGIN_W-1] || rel_q_old[MARGIN_W-1] ||
                       (sch_rd[HR_W-1] && !hr_sc[HR_W-1]));
  end

  assign rel_act_sub    = {{(14 - SUB_IDX_W) {1'b0}}, wr_rel_sub};
  assign rel_act_commit = !hr_sc[HR_W-1];

  // ==========================================================================
  // Wake-up compute (phase 1)
  // ==========================================================================
  // A peak wake-up is dropped for a node with a decision in flight, including
  // the pick of this slot. A committed wake-up is always applied.
  wire wq_pick = pick_moved && (rptr_queue == wq_node_q);
  wire ws_pick = pick_moved && (head_q == ws_node_q);

  always @(*) begin
    wq_wr        = phase && wq_q && (wcq_q || (wq_kind_q != WAKE_PEAK) ||
                   ((qflightx_rd[class_of(wq_node_q)][FLIGHT_W-1-:8] == 0) && !wq_pick));
    ws_wr        = phase && ws_q && (wcs_q || (ws_kind_q != WAKE_PEAK) ||
                   ((sflightx_rd[FLIGHT_W-1-:8] == 0) && !ws_pick));
    wq_act_valid = wq_wr && (wq_kind_q == WAKE_PEAK || wcq_q);
    ws_act_valid = ws_wr;
  end

  assign wq_act_sub = {{(14 - SUB_IDX_W) {1'b0}}, sub_of(wq_node_q)};
  assign ws_act_sub = {{(14 - SUB_IDX_W) {1'b0}}, ws_node_q};

  // A wake-up that leaves the subscriber below zero cannot append it. The
  // margin of a committed wake-up is taken before the pick of this cycle.
  wire signed [MARGIN_W-1:0] ws_margin = $signed({{2{sphx_rd[HR_W-1]}}, sphx_rd}) -
                                         $signed({6'd0, sflightx_rd[SUM_W-1:0]});

  // A configuration return appends like a peak wake-up, from the headrooms
  // it sets and the sums in flight
  wire signed [MARGIN_W-1:0] wc_margin = $signed({{2{ws_hr_q[HR_W-1]}}, ws_hr_q}) -
                                         $signed({6'd0, sflightx_rd[SUM_W-1:0]});

  assign ws_act_peak   = (ws_kind_q == WAKE_PEAK) || wcs_q;
  assign ws_act_live   = wcs_q ? !wc_margin[MARGIN_W-1] :
                         !ws_hr_q[HR_W-1] && (ws_act_peak || !ws_margin[MARGIN_W-1]);
  assign ws_act_commit = wcs_q ? !wc_commit_q[HR_W-1] :
                         (!ws_act_peak || !schx_rd[HR_W-1]);

endmodule
