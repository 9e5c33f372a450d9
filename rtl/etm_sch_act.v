// ============================================================================
// etm_sch_act.v : activation queues, list appends and table access
// ============================================================================

module etm_sch_act (
    clk,
    rst_n,
    phase,
    init_active,
    init_addr,
    sch_init_done,
    cfg_tbl_valid,
    cfg_tbl_write,
    cfg_tbl_id,
    cfg_tbl_index,
    cfg_tbl_wdata,
    sch_tbl_done,
    sch_tbl_busy,
    sch_tbl_rdata,
    cache_act_valid,
    cache_act_sub,
    cache_act_class0,
    cache_act_fill,
    rel_rd_valid,
    rel_rd_sub,
    ws_rd_valid,
    ws_rd_sub,
    notice_rd_valid,
    notice_rd_sub,
    edit_valid,
    edit_remove,
    edit_group,
    edit_list,
    edit_head,
    move_valid,
    move_list,
    unlink_valid,
    list_ne_prio,
    list_ne_commit,
    list_ne_excess,
    rel_act_valid,
    rel_act_sub,
    rel_act_prio,
    rel_act_commit,
    rel_act_sdep,
    wq_act_valid,
    wq_act_sub,
    wq_act_prio,
    ws_act_valid,
    ws_act_sub,
    ws_act_prio,
    ws_act_live,
    ws_act_peak,
    ws_act_commit,
    rel_backlog,
    fill_room,
    wake_room,
    cfg_room,
    tok_wait,
    act_sub_sel,
    aux_queue_sel,
    aux_sub,
    aux_scfg,
    aux_sph,
    aux_sch_sign,
    aux_sflight,
    aux_sdep,
    aux_qweight,
    arr_data,
    rel_arr_data,
    memb_data,
    act_withhold,
    second_app_word,
    tog_app_wr_en,
    tog_app_wr_data,
    tog_stage_wr_en,
    tog_stage_wr_data,
    tog_rem_wr_en,
    tog_rem_wr_data,
    second_sub_sel,
    second_prio_en,
    second_sph,
    second_sch_sign,
    second_sflight,
    second_sdep,
    second_arr,
    grp_rd_port,
    grp_rd_weight,
    grp_rd_idle,
    app_valid,
    app_second_valid,
    app_second_sub,
    scfg_wr_valid,
    scfg_wr_data,
    qwt_wr_valid,
    grp_wr_valid,
    cfg_access
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer ACT_SRCS = 7;

  // Activation sources in the order of the first activation
  localparam integer ACT_PRIO    = 0;
  localparam integer ACT_EXPRESS = 1;
  localparam integer ACT_CACHE   = 2;
  localparam integer ACT_REL     = 3;
  localparam integer ACT_WQ      = 4;
  localparam integer ACT_WS      = 5;
  localparam integer ACT_FILL    = 6;

  input  wire                      clk;
  input  wire                      rst_n;
  input  wire                      phase;
  input  wire                      init_active;
  input  wire [13:0]               init_addr;
  input  wire                      sch_init_done;

  // Table access
  input  wire                      cfg_tbl_valid;
  input  wire                      cfg_tbl_write;
  input  wire [TBL_ID_W-1:0]       cfg_tbl_id;
  input  wire [QUEUE_W-1:0]        cfg_tbl_index;
  input  wire [TBL_DATA_W-1:0]     cfg_tbl_wdata;
  output reg                       sch_tbl_done;
  output reg                       sch_tbl_busy;
  output reg  [TBL_DATA_W-1:0]     sch_tbl_rdata;

  // Activation sources
  input  wire                      cache_act_valid;
  input  wire [SUB_W-1:0]          cache_act_sub;
  input  wire                      cache_act_class0;
  input  wire                      cache_act_fill;
  input  wire                      rel_rd_valid;
  input  wire [SUB_W-1:0]          rel_rd_sub;
  input  wire                      ws_rd_valid;
  input  wire [SUB_W-1:0]          ws_rd_sub;
  input  wire                      notice_rd_valid;
  input  wire [SUB_W-1:0]          notice_rd_sub;
  input  wire                      edit_valid;
  input  wire                      edit_remove;
  input  wire [GROUP_W-1:0]        edit_group;
  input  wire [1:0]                edit_list;
  input  wire [SUB_W-1:0]          edit_head;
  input  wire                      move_valid;
  input  wire [1:0]                move_list;
  input  wire                      unlink_valid;
  input  wire [NUM_GROUPS-1:0]     list_ne_prio;
  input  wire [NUM_GROUPS-1:0]     list_ne_commit;
  input  wire [NUM_GROUPS-1:0]     list_ne_excess;
  input  wire                      rel_act_valid;
  input  wire [SUB_W-1:0]          rel_act_sub;
  input  wire                      rel_act_prio;
  input  wire                      rel_act_commit;
  input  wire [33:0]               rel_act_sdep;
  input  wire                      wq_act_valid;
  input  wire [SUB_W-1:0]          wq_act_sub;
  input  wire                      wq_act_prio;
  input  wire                      ws_act_valid;
  input  wire [SUB_W-1:0]          ws_act_sub;
  input  wire                      ws_act_prio;
  input  wire                      ws_act_live;
  input  wire                      ws_act_peak;
  input  wire                      ws_act_commit;

  // Queue levels for the sources that cannot wait
  output wire                      rel_backlog;
  output wire                      fill_room;
  output wire                      wake_room;
  output reg  [1:0]                cfg_room;
  input  wire [1:0]                tok_wait;

  // Reads in phase 1
  output reg  [SUB_W-1:0]          act_sub_sel;
  output reg  [QUEUE_W-1:0]        aux_queue_sel;
  output reg  [SUB_W-1:0]          aux_sub;
  input  wire [25:0]               aux_scfg;
  input  wire [HR_W-1:0]           aux_sph;
  input  wire                      aux_sch_sign;
  input  wire [29:0]               aux_sflight;
  input  wire [33:0]               aux_sdep;
  input  wire [WEIGHT_W-1:0]       aux_qweight;
  input  wire [33:0]               arr_data;
  input  wire [33:0]               rel_arr_data;
  input  wire [2:0]                memb_data;
  input  wire                      act_withhold;
  output wire [2:0]                second_app_word;
  input  wire                      tog_app_wr_en;
  input  wire [2:0]                tog_app_wr_data;
  input  wire                      tog_stage_wr_en;
  input  wire [2:0]                tog_stage_wr_data;
  input  wire                      tog_rem_wr_en;
  input  wire [2:0]                tog_rem_wr_data;
  output reg  [SUB_W-1:0]          second_sub_sel;
  input  wire                      second_prio_en;
  input  wire [HR_W-1:0]           second_sph;
  input  wire                      second_sch_sign;
  input  wire [21:0]               second_sflight;
  input  wire [33:0]               second_sdep;
  input  wire [33:0]               second_arr;
  input  wire [PORT_W-1:0]         grp_rd_port;
  input  wire [WEIGHT_W-1:0]       grp_rd_weight;
  input  wire                      grp_rd_idle;

  // Writes in phase 0
  output reg  [2:0]                app_valid;
  output reg  [2:0]                app_second_valid;
  output reg  [SUB_W-1:0]          app_second_sub;
  output reg                       scfg_wr_valid;
  output reg  [25:0]               scfg_wr_data;
  output reg                       qwt_wr_valid;
  output reg                       grp_wr_valid;
  // The phase 0 cycle of a table access
  output wire                      cfg_access;

  wire [7:0] act_count[0:ACT_SRCS-1];
  reg        aux_act;
  reg        second_act;
  wire [2:0] second_memb;

  // Notices are never held, so their activations come right after the
  // express queue in the service order and keep the room above this mark.
  // Table accesses, which take an activation slot, stop at the mark. Fills
  // stop while their own activation queue is nearly full.
  wire [8:0] act_count_cache = {1'b0, act_count[ACT_PRIO]} + {1'b0, act_count[ACT_CACHE]};
  wire       act_room_cfg    = (act_count_cache < 9'd16);

  assign fill_room    = (act_count[ACT_FILL] < 8'd12);
  // A configuration return pushes its wake-up activation without room, so
  // the token engine starts a write of a queue or a subscriber only below
  // the same mark, registered, and the queue holds one entry above it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_room <= 2'b00;
    end else begin
      cfg_room <= {act_count[ACT_WS] < 8'd28, act_count[ACT_WQ] < 8'd28};
    end
  end

  // Releases cannot be held, so decisions stop while their activations queue.
  assign rel_backlog  = (act_count[ACT_REL] > 8'd16);

  // ==========================================================================
  // Source filter
  // ==========================================================================
  wire              cache_act_keep;
  wire              rel_push;
  wire [SUB_W-1:0]  rel_push_sub;
  wire              ws_push;
  wire [SUB_W-1:0]  ws_push_sub;

  etm_sch_act_filter u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase           (phase),
      .init_active     (init_active),
      .init_addr       (init_addr),
      .edit_valid      (edit_valid),
      .edit_remove     (edit_remove),
      .edit_group      (edit_group),
      .edit_list       (edit_list),
      .edit_head       (edit_head),
      .move_valid      (move_valid),
      .move_list       (move_list),
      .unlink_valid    (unlink_valid),
      .list_ne_prio    (list_ne_prio),
      .list_ne_commit  (list_ne_commit),
      .list_ne_excess  (list_ne_excess),
      .app_valid       (app_valid),
      .app_sub         (aux_sub),
      .app_second_valid(app_second_valid),
      .app_second_sub  (app_second_sub),
      .second_rd_valid (phase),
      .second_rd_sub   (second_sub_sel),
      .second_memb     (second_memb),
      .second_app_word (second_app_word),
      .tog_app_wr_en   (tog_app_wr_en),
      .tog_app_wr_data (tog_app_wr_data),
      .tog_stage_wr_en (tog_stage_wr_en),
      .tog_stage_wr_data(tog_stage_wr_data),
      .tog_rem_wr_en   (tog_rem_wr_en),
      .tog_rem_wr_data (tog_rem_wr_data),
      .prio_wr_valid   (scfg_wr_valid),
      .prio_wr_sub     (aux_sub),
      .prio_wr_data    (scfg_wr_data[8]),
      .notice_rd_valid (notice_rd_valid),
      .notice_rd_sub   (notice_rd_sub),
      .rel_rd_valid    (rel_rd_valid),
      .rel_rd_sub      (rel_rd_sub),
      .ws_rd_valid     (ws_rd_valid),
      .ws_rd_sub       (ws_rd_sub),
      .cache_act_sub   (cache_act_sub),
      .cache_act_class0(cache_act_class0),
      .cache_act_fill  (cache_act_fill),
      .cache_act_keep  (cache_act_keep),
      .rel_act_valid   (rel_act_valid),
      .rel_act_sub     (rel_act_sub),
      .rel_act_commit  (rel_act_commit),
      .rel_act_prio    (rel_act_prio),
      .rel_act_sdep    (rel_act_sdep),
      .arr_data        (rel_arr_data),
      .rel_push        (rel_push),
      .rel_push_sub    (rel_push_sub),
      .ws_act_valid    (ws_act_valid),
      .ws_act_sub      (ws_act_sub),
      .ws_act_live     (ws_act_live),
      .ws_act_peak     (ws_act_peak),
      .ws_act_commit   (ws_act_commit),
      .ws_act_prio     (ws_act_prio),
      .ws_push         (ws_push),
      .ws_push_sub     (ws_push_sub)
  );

  // ==========================================================================
  // Activation queues
  // ==========================================================================
  wire [ACT_SRCS-1:0] act_push;
  wire [13:0]         act_push_sub[0:ACT_SRCS-1];
  wire [ACT_SRCS-1:0] act_empty;
  wire [13:0]         act_head[0:ACT_SRCS-1];

  // Releases and wake-ups of priority subscribers take the express queue,
  // served first, so that priority work never waits behind normal
  // activations. It is used only while the notice activations are few, which
  // keeps the bound on their queues.
  //
  // The release filter decides in phase 0 and its result is registered, so
  // the release is pushed in phase 1 beside the wake-ups and takes the
  // express queue first.
  reg         rel_push_q;
  reg  [13:0] rel_push_sub_q;
  reg         rel_prio_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_push_q <= 1'b0;
    end else begin
      rel_push_q <= !phase && rel_push;
    end
  end

  always @(posedge clk) begin
    if (!phase) begin
      rel_push_sub_q <= rel_push_sub;
      rel_prio_q     <= rel_act_prio;
    end
  end

  wire express_room = (act_count_cache < 9'd8) && (act_count[ACT_EXPRESS] < 8'd4);
  wire rel_express  = rel_push_q && rel_prio_q && express_room;
  wire ws_express   = ws_push && ws_act_prio && express_room && !rel_express;
  wire wq_express   = wq_act_valid && wq_act_prio && express_room && !rel_express && !ws_express;
  wire notice_push  = cache_act_valid && !cache_act_fill && cache_act_keep;

  assign act_push[ACT_EXPRESS]     = rel_express || ws_express || wq_express;
  assign act_push[ACT_PRIO]        = notice_push && cache_act_class0;
  assign act_push[ACT_CACHE]       = notice_push && !cache_act_class0;
  assign act_push[ACT_FILL]        = cache_act_valid && cache_act_fill;
  assign act_push[ACT_REL]         = rel_push_q && !rel_express;
  assign act_push[ACT_WQ]          = wq_act_valid && !wq_express;
  assign act_push[ACT_WS]          = ws_push && !ws_express;
  assign act_push_sub[ACT_EXPRESS] = rel_express ? rel_push_sub_q :
                                     ws_express  ? ws_push_sub : wq_act_sub;
  assign act_push_sub[ACT_PRIO]    = cache_act_sub;
  assign act_push_sub[ACT_CACHE]   = cache_act_sub;
  assign act_push_sub[ACT_REL]     = rel_push_sub_q;
  assign act_push_sub[ACT_WQ]      = wq_act_sub;
  assign act_push_sub[ACT_WS]      = ws_push_sub;
  assign act_push_sub[ACT_FILL]    = cache_act_sub;

  // Whether the service of a phase 1 cycle is withheld is known late in
  // that cycle, so the queues are popped in the next cycle from a register.
  // The releases and wake-ups of a phase 1 cycle are pushed in the next
  // cycle as well, because their filters take the pick edit of the push
  // cycle. The counts take both as made.
  reg  [ACT_SRCS-1:0] pop_q;
  wire [ACT_SRCS-1:0] push_q;
  wire [ACT_SRCS-1:0] push_kept;

  // Release activations get room for every tag, because a release cannot be
  // held. Notice activations are bounded by their place in the service
  // order, and the other sources are held back before their queue fills.
  /* verilator lint_off PINCONNECTEMPTY */
  genvar a;
  generate
    for (a = 0; a < ACT_SRCS; a = a + 1) begin : g_act
      localparam integer ACT_DEPTH = (a == ACT_REL) ? NUM_TAGS :
                                     (a == ACT_EXPRESS) ? 8 : (a == ACT_FILL) ? 16 : 32;
      localparam integer CNT_W     = $clog2(ACT_DEPTH + 1);

      localparam integer LATE_PUSH = ((a == ACT_EXPRESS) || (a == ACT_REL) || (a == ACT_WQ) ||
                                      (a == ACT_WS)) ? 1 : 0;

      wire [CNT_W-1:0] count;
      wire [CNT_W-1:0] count_left = count + {{(CNT_W - 1) {1'b0}}, push_q[a]} -
                                    {{(CNT_W - 1) {1'b0}}, pop_q[a]};

      // An activation reads the subscriber state when it is served, so a
      // repeat of the newest queued entry is dropped. The express queue
      // compares every source, so that its late choice only selects.
      reg  [13:0] last_sub;
      reg         last_queued;
      reg         late_push_q;
      reg  [13:0] late_sub_q;
      wire        match_own    = (last_sub == act_push_sub[a]);
      wire        match_rel    = (last_sub == rel_push_sub_q);
      wire        match_ws     = (last_sub == ws_push_sub);
      wire        match_wq     = (last_sub == wq_act_sub);
      wire        match_source = rel_express ? match_rel : (ws_express ? match_ws : match_wq);
      wire        repeat_match = (a == ACT_EXPRESS) ? match_source : match_own;
      wire        repeat_push  = last_queued && !act_empty[a] && repeat_match;
      wire        push         = act_push[a] && !repeat_push;
      wire        last_take    = (LATE_PUSH != 0) ? late_push_q : push;
      wire [13:0] last_next    = (LATE_PUSH != 0) ? late_sub_q : act_push_sub[a];

      // The queues pushed in phase 1 note their newest entry in the next
      // cycle, before their next push.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_sub    <= 14'd0;
          last_queued <= 1'b0;
        end else if (last_take) begin
          last_sub    <= last_next;
          last_queued <= 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          late_push_q <= 1'b0;
        end else begin
          late_push_q <= (LATE_PUSH != 0) && push;
        end
      end

      always @(posedge clk) begin
        late_sub_q <= act_push_sub[a];
      end

      assign push_q[a]    = late_push_q;
      assign push_kept[a] = push;

      etm_fifo #(
          .DEPTH(ACT_DEPTH),
          .WIDTH(14)
      ) u_act_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     ((LATE_PUSH != 0) ? late_push_q : push),
          .push_data((LATE_PUSH != 0) ? late_sub_q : act_push_sub[a]),
          .pop      (pop_q[a]),
          .pop_data (act_head[a]),
          .empty    (),
          .full     (),
          .count    (count)
      );

      assign act_empty[a] = (count_left == {CNT_W{1'b0}});
      assign act_count[a] = {{(8 - CNT_W) {1'b0}}, count_left};
    end
  endgenerate
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Activation and table access (read in phase 1, apply in phase 0)
  // ==========================================================================
  reg                 cfg_start;
  reg                 cfg_active;
  reg                 cfg_wait;
  reg                 aux_cfg;
  reg                 withheld_q;
  reg                 express_last_q;
  reg  [2:0]          rotate_q;
  integer             s;

  localparam [ACT_SRCS-1:0] EXPRESS_BIT = 7'b0000001 << ACT_EXPRESS;
  localparam [ACT_SRCS-1:0] NOTICE_BITS = (7'b0000001 << ACT_PRIO) | (7'b0000001 << ACT_CACHE);

  // The first activation takes the first non-empty queue in index order.
  wire [ACT_SRCS-1:0] act_ready   = ~act_empty;
  wire [ACT_SRCS-1:0] first_ready = act_ready & (~act_ready + 1'b1);

  // The second takes express every other time, and otherwise the first
  // non-empty queue at or after the rotating pointer.
  wire [ACT_SRCS-1:0] rotate_set   = act_ready & ~first_ready & ~EXPRESS_BIT;
  wire [ACT_SRCS-1:0] rotate_mask  = {ACT_SRCS{1'b1}} << rotate_q;
  wire [ACT_SRCS-1:0] rotate_upper = rotate_set & rotate_mask;
  wire [ACT_SRCS-1:0] rotate_from  = (rotate_upper != {ACT_SRCS{1'b0}}) ? rotate_upper : rotate_set;
  wire [ACT_SRCS-1:0] rotate_pick  = rotate_from & (~rotate_from + 1'b1);
  wire                express_free = act_ready[ACT_EXPRESS] && !first_ready[ACT_EXPRESS];
  wire                take_express = express_free &&
                                     (!express_last_q || (rotate_set == {ACT_SRCS{1'b0}}));
  wire [ACT_SRCS-1:0] second_ready = take_express ? EXPRESS_BIT : rotate_pick;
  wire [ACT_SRCS-1:0] second_choice = cfg_start ? first_ready : second_ready;

  // A withheld service keeps only a notice taken first.
  wire [ACT_SRCS-1:0] first_kept   = act_withhold ? (first_ready & NOTICE_BITS) : first_ready;
  wire [ACT_SRCS-1:0] first_served = cfg_start ? {ACT_SRCS{1'b0}} : first_kept;
  wire [ACT_SRCS-1:0] second_served = cfg_start ? first_kept :
                                      (act_withhold ? {ACT_SRCS{1'b0}} : second_ready);

  reg  [2:0]          rotate_next;
  integer             r;

  always @(*) begin
    rotate_next = rotate_q;
    for (r = 0; r < ACT_SRCS; r = r + 1) begin
      if (rotate_pick[r]) begin
        rotate_next = (r == ACT_SRCS - 1) ? 3'd0 : (r == ACT_EXPRESS - 1) ? 3'd2 : r[2:0] + 3'd1;
      end
    end
  end

  always @(*) begin
    act_sub_sel    = act_head[ACT_SRCS-1];
    second_sub_sel = 14'd0;
    cfg_start      = phase && sch_init_done && cfg_tbl_valid && !cfg_active && !cfg_wait &&
                     act_room_cfg && !withheld_q;
    for (s = ACT_SRCS - 1; s >= 0; s = s - 1) begin
      if (!act_empty[s]) begin
        act_sub_sel = act_head[s];
      end
      if (second_choice[s]) begin
        second_sub_sel = act_head[s];
      end
    end
    if (cfg_start) begin
      act_sub_sel = (cfg_tbl_id == TBL_QUEUE_CFG) ?
                    ({{(14 - SUB_IDX_W) {1'b0}}, cfg_tbl_index[QUEUE_IDX_W-1-:SUB_IDX_W]}) :
                    cfg_tbl_index[13:0];
    end
    aux_queue_sel = (cfg_start && cfg_tbl_id == TBL_QUEUE_CFG) ? cfg_tbl_index :
                    ({2'd0, act_sub_sel} << CLASS_IDX_W);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aux_act        <= 1'b0;
      second_act     <= 1'b0;
      aux_cfg        <= 1'b0;
      cfg_active     <= 1'b0;
      cfg_wait       <= 1'b0;
      pop_q          <= {ACT_SRCS{1'b0}};
      withheld_q     <= 1'b0;
      express_last_q <= 1'b0;
      rotate_q       <= 3'd0;
    end else begin
      aux_act    <= phase && (first_served != {ACT_SRCS{1'b0}});
      second_act <= phase && (second_served != {ACT_SRCS{1'b0}});
      pop_q      <= phase ? (first_served | second_served) : {ACT_SRCS{1'b0}};
      aux_cfg    <= cfg_start;
      cfg_wait   <= sch_tbl_done;
      if (cfg_start) begin
        cfg_active <= 1'b1;
      end else if (sch_tbl_done) begin
        cfg_active <= 1'b0;
      end
      if (phase) begin
        withheld_q <= act_withhold;
      end
      if (phase && !cfg_start && !act_withhold && (second_ready != {ACT_SRCS{1'b0}})) begin
        express_last_q <= take_express;
        if (!take_express) begin
          rotate_q <= rotate_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (phase) begin
      aux_sub        <= act_sub_sel;
      app_second_sub <= second_sub_sel;
    end
  end

  // ==========================================================================
  // Wake-up room
  // ==========================================================================
  // The wake-up ready outputs leave from this register, so the room of a
  // phase 0 cycle is worked out in the phase 1 cycle before it, from the
  // counts that this cycle leaves. The push and the pop of the cycle are
  // known late, so each compare is made for every outcome beforehand. While
  // a write waits for room, wake-ups of its level stop one entry lower, so
  // the queue falls below the mark at its next service.
  localparam [13:0] INIT_LAST = NUM_SUBSCRIBERS[13:0] - 14'd1;

  wire [ACT_SRCS-1:0] act_pop   = first_served | second_served;
  wire                init_next = init_active && (init_addr != INIT_LAST);
  reg  [1:0]          level_room;
  reg                 wake_room_q;
  reg  [7:0]          room_count;
  reg  [7:0]          room_mark;
  reg  [1:0]          room_step;
  integer             l;

  always @(*) begin
    for (l = 0; l < 2; l = l + 1) begin
      room_count = (l == 0) ? act_count[ACT_WQ] : act_count[ACT_WS];
      room_mark  = tok_wait[l] ? 8'd27 : 8'd28;
      room_step  = (l == 0) ? {push_kept[ACT_WQ], act_pop[ACT_WQ]} :
                              {push_kept[ACT_WS], act_pop[ACT_WS]};
      case (room_step)
        2'b10:   level_room[l] = (room_count + 8'd1) < room_mark;
        2'b01:   level_room[l] = room_count < (room_mark + 8'd1);
        default: level_room[l] = room_count < room_mark;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_room_q <= 1'b0;
    end else begin
      wake_room_q <= phase && (level_room == 2'b11) && !init_next;
    end
  end

  assign wake_room = wake_room_q;

  // Activation: append to the lists whose backlog exists and that the
  // subscriber is not a member of yet
  wire        aux_prio_en = aux_scfg[8];
  wire        aux_elig    = $signed({{2{aux_sph[25]}}, aux_sph}) >= $signed({6'd0, aux_sflight[21:0]});
  wire        back0       = (arr_data[16:0] != aux_sdep[16:0]);
  wire        backn       = (arr_data[33:17] != aux_sdep[33:17]);
  wire        want_prio   = aux_prio_en && back0;
  wire        want_norm   = backn || (!aux_prio_en && back0);
  wire        to_commit   = !aux_sch_sign;
  wire        sub_idle    = !back0 && !backn && (aux_sflight[29:22] == 0) && !aux_sph[25] &&
                            (memb_data == 3'b000);

  always @(*) begin
    app_valid = 3'b000;
    if (!phase && aux_act && aux_elig) begin
      app_valid[0] = want_prio && !memb_data[0];
      if (to_commit) begin
        app_valid[1] = want_norm && !memb_data[1];
      end else begin
        app_valid[2] = want_norm && !memb_data[2];
      end
    end
  end

  // Second activation: the same appends from its own copies. A subscriber
  // served by both activations is appended by the first alone, because
  // neither sees the other's appends.
  wire second_elig      = $signed({{2{second_sph[HR_W-1]}}, second_sph}) >=
                          $signed({6'd0, second_sflight});
  wire second_back0     = (second_arr[16:0] != second_sdep[16:0]);
  wire second_backn     = (second_arr[33:17] != second_sdep[33:17]);
  wire second_want_prio = second_prio_en && second_back0;
  wire second_want_norm = second_backn || (!second_prio_en && second_back0);
  wire second_same      = aux_act && (app_second_sub == aux_sub);

  always @(*) begin
    app_second_valid = 3'b000;
    if (!phase && second_act && second_elig && !second_same) begin
      app_second_valid[0] = second_want_prio && !second_memb[0];
      if (!second_sch_sign) begin
        app_second_valid[1] = second_want_norm && !second_memb[1];
      end else begin
        app_second_valid[2] = second_want_norm && !second_memb[2];
      end
    end
  end

  // Table access
  assign cfg_access = !phase && aux_cfg;

  wire sub_guard = (cfg_tbl_wdata[TE_GROUP_LSB+:GROUP_W] != aux_scfg[17:9]) ||
                   (cfg_tbl_wdata[TE_PRIO_EN_BIT] != aux_scfg[8]);
  wire grp_guard = (cfg_tbl_wdata[TE_PORT_LSB+:2] != grp_rd_port);

  always @(*) begin
    scfg_wr_valid = 1'b0;
    qwt_wr_valid  = 1'b0;
    grp_wr_valid  = 1'b0;
    scfg_wr_data  = {cfg_tbl_wdata[TE_WEIGHT_LSB+:8], cfg_tbl_wdata[TE_GROUP_LSB+:9],
                     cfg_tbl_wdata[TE_PRIO_EN_BIT], cfg_tbl_wdata[TE_ADJ_LSB+:8]};
    if (!phase && aux_cfg && cfg_tbl_write) begin
      case (cfg_tbl_id)
        TBL_QUEUE_CFG: qwt_wr_valid = 1'b1;
        TBL_SUB_CFG:   scfg_wr_valid = !sub_guard || sub_idle;
        TBL_GROUP_CFG: grp_wr_valid = !grp_guard || grp_rd_idle;
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tbl_done  <= 1'b0;
      sch_tbl_busy  <= 1'b0;
      sch_tbl_rdata <= 128'd0;
    end else begin
      sch_tbl_done <= !phase && aux_cfg;
      if (!phase && aux_cfg) begin
        sch_tbl_busy  <= 1'b0;
        sch_tbl_rdata <= 128'd0;
        case (cfg_tbl_id)
          TBL_QUEUE_CFG: begin
            sch_tbl_rdata[TE_WEIGHT_LSB+:8] <= aux_qweight;
          end
          TBL_SUB_CFG: begin
            sch_tbl_busy                     <= cfg_tbl_write && sub_guard && !sub_idle;
            sch_tbl_rdata[TE_GROUP_LSB+:9]   <= aux_scfg[17:9];
            sch_tbl_rdata[TE_PRIO_EN_BIT]    <= aux_scfg[8];
            sch_tbl_rdata[TE_ADJ_LSB+:8]     <= aux_scfg[7:0];
            sch_tbl_rdata[TE_WEIGHT_LSB+:8]  <= aux_scfg[25:18];
          end
          TBL_GROUP_CFG: begin
            sch_tbl_busy                     <= cfg_tbl_write && grp_guard && !grp_rd_idle;
            sch_tbl_rdata[TE_PORT_LSB+:2]    <= grp_rd_port;
            sch_tbl_rdata[TE_WEIGHT_LSB+:8]  <= grp_rd_weight;
          end
          default: begin
          end
        endcase
      end
    end
  end

endmodule
