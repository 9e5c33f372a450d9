// ============================================================================
// etm_sch_list.v : subscriber lists of every group
// ============================================================================

module etm_sch_list (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  phase,

    // Table initialization
    input  wire                  init_active,
    // Subscriber buses are 14 bits wide and smaller builds use the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]           init_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Heads of the next candidate group (phase 1), head read of the picking
    // decision (phase 0)
    input  wire [8:0]            next_group,
    input  wire [8:0]            alt_group,
    input  wire                  next_alt,
    input  wire [8:0]            pick_group,
    input  wire                  pick_prio,
    output wire [1:0]            pick_list,
    output wire                  pick_ne,
    output wire [13:0]           pick_head,
    output wire                  pick_alone,

    // Pick edit (phase 1)
    input  wire                  edit_valid,
    input  wire                  edit_remove,
    input  wire [8:0]            edit_group,
    input  wire [1:0]            edit_list,
    input  wire                  move_valid,
    input  wire [1:0]            move_list,
    input  wire                  unlink_valid,

    // Appends of the two activations of a slot (phase 0), the first ahead
    input  wire [2:0]            app_valid,
    input  wire [8:0]            app_group,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]           app_node,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [2:0]            app_second_valid,
    input  wire [8:0]            app_second_group,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [13:0]           app_second_node,
    /* verilator lint_on UNUSEDSIGNAL */

    // Membership read (head in phase 0, activation in phase 1)
    input  wire                  memb_rd_en,
    input  wire [13:0]           memb_rd_node,
    output wire [2:0]            memb_rd_data,

    // Toggle writes for every membership copy
    input  wire [2:0]            second_app_word,
    output wire                  tog_app_wr_en,
    output wire [2:0]            tog_app_wr_data,
    output wire                  tog_stage_wr_en,
    output wire [2:0]            tog_stage_wr_data,
    output wire                  tog_rem_wr_en,
    output wire [2:0]            tog_rem_wr_data,

    // Service of the slot withheld for a held link write
    output wire                  act_withhold,

    output wire                  edit_clear,
    output wire                  edit_set,
    output wire [511:0]          list_ne_prio,
    output wire [511:0]          list_ne_commit,
    output wire [511:0]          list_ne_excess
);

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer NUM_LISTS = 3;

  // Arrays are sized for four lists so that a two-bit list number never
  // indexes past the end. The fourth list is never written and synthesis
  // removes it.
  localparam integer LIST_SLOTS = 4;

  // ==========================================================================
  // Non-empty flops
  // ==========================================================================
  reg [NUM_GROUPS-1:0] ne_q[0:LIST_SLOTS-1];

  assign list_ne_prio   = ne_q[0];
  assign list_ne_commit = ne_q[1];
  assign list_ne_excess = ne_q[2];

  wire [SUB_IDX_W-1:0] app_sub        = app_node[SUB_IDX_W-1:0];
  wire [SUB_IDX_W-1:0] app_second_sub = app_second_node[SUB_IDX_W-1:0];
  wire                 app_same_group = (app_second_group == app_group);

  // Edit state of the decision in its subscriber level
  reg  [SUB_IDX_W-1:0] edit_head;
  reg  [SUB_IDX_W-1:0] held_head[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] held_tail[0:NUM_LISTS-1];
  reg                  successor_joined_q;
  reg  [SUB_IDX_W-1:0] joined_sub_q;
  wire [SUB_IDX_W-1:0] link_rd_data[0:LIST_SLOTS-1];
  wire [SUB_IDX_W-1:0] pred_rd_data[0:LIST_SLOTS-1];
  wire [SUB_IDX_W-1:0] pick_sub;

  wire [SUB_IDX_W-1:0] edit_tail      = (edit_list == 2'd0) ? held_tail[0] :
                                        (edit_list == 2'd1) ? held_tail[1] : held_tail[2];
  wire                 edit_alone     = (edit_head == edit_tail);

  // Excess head without a sibling, for the subscriber level's deficit
  assign pick_alone = (edit_head == held_tail[2]);
  wire [SUB_IDX_W-1:0] edit_successor = successor_joined_q ? joined_sub_q : link_rd_data[edit_list];
  wire                 edit_now       = phase && edit_valid && ne_q[edit_list][edit_group];
  wire                 move_now       = phase && move_valid && ne_q[edit_list][edit_group] &&
                                        (move_list != edit_list);

  // Unlink of the head from the other normal list, which move_list names.
  // The other list's head and tail are held with the appends of the head
  // read, and its links of the head are forwarded from those appends.
  reg                  other_succ_fwd_q;
  reg  [SUB_IDX_W-1:0] other_succ_sub_q;
  reg                  other_pred_fwd_q;
  reg  [SUB_IDX_W-1:0] other_pred_sub_q;

  wire [SUB_IDX_W-1:0] other_head     = (move_list == 2'd1) ? held_head[1] : held_head[2];
  wire [SUB_IDX_W-1:0] other_tail     = (move_list == 2'd1) ? held_tail[1] : held_tail[2];
  wire                 unlink_head    = (edit_head == other_head);
  wire                 unlink_tail    = (edit_head == other_tail);
  wire                 unlink_alone   = unlink_head && unlink_tail;
  wire                 unlink_middle  = !unlink_head && !unlink_tail;
  wire [SUB_IDX_W-1:0] unlink_succ    = other_succ_fwd_q ? other_succ_sub_q : link_rd_data[move_list];
  wire [SUB_IDX_W-1:0] unlink_pred    = other_pred_fwd_q ? other_pred_sub_q : pred_rd_data[move_list];
  wire                 unlink_live    = phase && ne_q[edit_list][edit_group] &&
                                        ne_q[move_list][edit_group];
  wire                 unlink_now     = unlink_live && edit_valid && unlink_valid;

  // A move goes only to a list that its subscriber is not a member of, so
  // the membership read of the head steers the write data of the other list
  // between a move and an unlink ahead of the late edit outcome.
  wire [2:0]           other_member   = memb_rd_data;

  // ==========================================================================
  // Head and tail banks
  // ==========================================================================
  wire [SUB_IDX_W-1:0] check_head [0:NUM_LISTS-1];
  wire [SUB_IDX_W-1:0] check_tail [0:NUM_LISTS-1];
  wire [SUB_IDX_W-1:0] first_tail [0:NUM_LISTS-1];
  wire [SUB_IDX_W-1:0] second_tail[0:NUM_LISTS-1];
  reg                  head_first_wr_en  [0:NUM_LISTS-1];
  reg  [8:0]           head_first_wr_group[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] head_first_wr_data[0:NUM_LISTS-1];
  reg                  tail_first_wr_en  [0:NUM_LISTS-1];
  reg  [8:0]           tail_first_wr_group[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] tail_first_wr_data[0:NUM_LISTS-1];
  reg                  head_second_wr_en [0:NUM_LISTS-1];
  reg                  tail_second_wr_en [0:NUM_LISTS-1];

  integer b;
  reg [1:0] bl;

  always @(*) begin
    for (b = 0; b < NUM_LISTS; b = b + 1) begin
      bl = b[1:0];
      if (phase) begin
        head_first_wr_en[b]    = (edit_now && edit_list == bl && !edit_alone) ||
                                 (move_now && move_list == bl && !ne_q[b][edit_group]) ||
                                 (unlink_now && move_list == bl && unlink_head && !unlink_tail);
        head_first_wr_group[b] = edit_group;
        head_first_wr_data[b]  = (edit_list == bl) ? edit_successor :
                                 other_member[b] ? unlink_succ : edit_head;
        tail_first_wr_en[b]    = (edit_now && edit_list == bl && !edit_remove && !edit_alone) ||
                                 (move_now && move_list == bl) ||
                                 (unlink_now && move_list == bl && unlink_tail && !unlink_head);
        tail_first_wr_group[b] = edit_group;
        tail_first_wr_data[b]  = (edit_list == bl || !other_member[b]) ? edit_head : unlink_pred;
        head_second_wr_en[b]   = 1'b0;
        tail_second_wr_en[b]   = 1'b0;
      end else begin
        // Both appends on one list: the first bank takes the first
        // subscriber as the head and the second as the tail.
        head_first_wr_en[b]    = !init_active && app_valid[b] && !ne_q[b][app_group];
        head_first_wr_group[b] = app_group;
        head_first_wr_data[b]  = app_sub;
        tail_first_wr_en[b]    = !init_active && app_valid[b];
        tail_first_wr_group[b] = app_group;
        tail_first_wr_data[b]  = (app_second_valid[b] && app_same_group) ? app_second_sub :
                                                                           app_sub;
        head_second_wr_en[b]   = !init_active && app_second_valid[b] &&
                                 !(app_valid[b] && app_same_group) &&
                                 !ne_q[b][app_second_group];
        tail_second_wr_en[b]   = !init_active && app_second_valid[b] &&
                                 !(app_valid[b] && app_same_group);
      end
    end
  end

  genvar l;
  generate
    for (l = 0; l < NUM_LISTS; l = l + 1) begin : g_bank
      etm_sch_list_bank #(
          .WIDTH(SUB_IDX_W)
      ) u_bank (
          .clk                 (clk),
          .rst_n               (rst_n),
          .phase               (phase),
          .check_group         (alt_group),
          .first_group         (app_group),
          .second_group        (app_second_group),
          .check_head          (check_head[l]),
          .check_tail          (check_tail[l]),
          .first_tail          (first_tail[l]),
          .second_tail         (second_tail[l]),
          .head_first_wr_en    (head_first_wr_en[l]),
          .head_first_wr_group (head_first_wr_group[l]),
          .head_first_wr_data  (head_first_wr_data[l]),
          .tail_first_wr_en    (tail_first_wr_en[l]),
          .tail_first_wr_group (tail_first_wr_group[l]),
          .tail_first_wr_data  (tail_first_wr_data[l]),
          .head_second_wr_en   (head_second_wr_en[l]),
          .head_second_wr_group(app_second_group),
          .head_second_wr_data (app_second_sub),
          .tail_second_wr_en   (tail_second_wr_en[l]),
          .tail_second_wr_group(app_second_group),
          .tail_second_wr_data (app_second_sub)
      );
    end
  endgenerate

  // ==========================================================================
  // Link writes as decided
  // ==========================================================================
  reg                  link_wr_en    [0:NUM_LISTS-1];
  reg                  link_wr_first [0:NUM_LISTS-1];
  reg                  link_wr_second[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] link_wr_addr  [0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] link_wr_data  [0:NUM_LISTS-1];
  reg                  link_buf_en   [0:NUM_LISTS-1];
  reg                  link_buf_second[0:NUM_LISTS-1];
  reg                  first_link    [0:NUM_LISTS-1];
  reg                  second_link   [0:NUM_LISTS-1];
  reg                  second_behind [0:NUM_LISTS-1];
  reg  [NUM_LISTS-1:0] edit_link;
  reg  [2:0]           rem_toggle;

  integer k;
  reg [1:0] kl;

  // An append's link address is the old tail of its list, which the banks
  // return in the next cycle. The address is named here by its source, and
  // the write stage picks it up with the data one cycle later.
  always @(*) begin
    for (k = 0; k < NUM_LISTS; k = k + 1) begin
      kl                 = k[1:0];
      edit_link[k]       = 1'b0;
      rem_toggle[k]      = 1'b0;
      link_buf_en[k]     = 1'b0;
      link_buf_second[k] = 1'b0;
      link_wr_first[k]   = 1'b0;
      link_wr_second[k]  = 1'b0;

      // The second append follows the first when both join one list of one
      // group, so its link is written at the first subscriber.
      second_behind[k] = app_valid[k] && app_same_group;
      first_link[k]    = !init_active && !phase && app_valid[k] && ne_q[k][app_group];
      second_link[k]   = !init_active && !phase && app_second_valid[k] &&
                         (second_behind[k] || ne_q[k][app_second_group]);

      if (phase) begin
        if (edit_now && edit_list == kl) begin
          edit_link[k]  = !edit_remove && !edit_alone;
          rem_toggle[k] = edit_remove;
        end else if (move_now && move_list == kl) begin
          edit_link[k]  = ne_q[k][edit_group];
          rem_toggle[k] = 1'b1;
        end else if (unlink_now && move_list == kl) begin
          // Only a middle entry has a predecessor whose link names it
          edit_link[k]  = unlink_middle;
          rem_toggle[k] = 1'b1;
        end
        link_wr_en[k]   = edit_link[k];
        link_wr_addr[k] = (edit_list == kl) ? edit_tail : other_member[k] ? unlink_pred : held_tail[k];
        link_wr_data[k] = (edit_list == kl || !other_member[k]) ? edit_head : unlink_succ;
      end else begin
        link_wr_en[k]      = first_link[k] || second_link[k];
        link_wr_first[k]   = first_link[k];
        link_wr_second[k]  = !first_link[k] && !second_behind[k];
        link_wr_addr[k]    = app_sub;
        link_wr_data[k]    = first_link[k] ? app_sub : app_second_sub;
        link_buf_en[k]     = first_link[k] && second_link[k];
        link_buf_second[k] = !second_behind[k];
      end
    end
  end

  // The buffer flag follows the buffer in the cycles in which writes are
  // decided, one cycle ahead of the buffer itself, so that the withheld
  // service of the cycle sees it.
  reg [NUM_LISTS-1:0] link_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_held <= {NUM_LISTS{1'b0}};
    end else begin
      for (k = 0; k < NUM_LISTS; k = k + 1) begin
        if (link_buf_en[k]) begin
          link_held[k] <= 1'b1;
        end else if (!link_wr_en[k]) begin
          link_held[k] <= 1'b0;
        end
      end
    end
  end

  assign act_withhold = phase && ((link_held & edit_link) != {NUM_LISTS{1'b0}});

  // ==========================================================================
  // Link write stage and link RAMs
  // ==========================================================================
  reg                  stage_wr_en    [0:NUM_LISTS-1];
  reg                  stage_wr_first [0:NUM_LISTS-1];
  reg                  stage_wr_second[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] stage_wr_addr  [0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] stage_wr_data  [0:NUM_LISTS-1];
  reg                  stage_buf_en   [0:NUM_LISTS-1];
  reg                  stage_buf_second[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] stage_buf_addr [0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] stage_buf_data [0:NUM_LISTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_LISTS; k = k + 1) begin
        stage_wr_en[k]  <= 1'b0;
        stage_buf_en[k] <= 1'b0;
      end
    end else begin
      for (k = 0; k < NUM_LISTS; k = k + 1) begin
        stage_wr_en[k]  <= link_wr_en[k];
        stage_buf_en[k] <= link_buf_en[k];
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < NUM_LISTS; k = k + 1) begin
      stage_wr_first[k]   <= link_wr_first[k];
      stage_wr_second[k]  <= link_wr_second[k];
      stage_wr_addr[k]    <= link_wr_addr[k];
      stage_wr_data[k]    <= link_wr_data[k];
      stage_buf_second[k] <= link_buf_second[k];
      stage_buf_addr[k]   <= app_sub;
      stage_buf_data[k]   <= app_second_sub;
    end
  end

  assign link_rd_data[LIST_SLOTS-1] = {SUB_IDX_W{1'b0}};

  generate
    for (l = 0; l < NUM_LISTS; l = l + 1) begin : g_list
      wire [SUB_IDX_W-1:0] port_addr = stage_wr_first[l]  ? first_tail[l] :
                                       stage_wr_second[l] ? second_tail[l] : stage_wr_addr[l];
      wire [SUB_IDX_W-1:0] buf_addr  = stage_buf_second[l] ? second_tail[l] : stage_buf_addr[l];

      /* verilator lint_off PINCONNECTEMPTY */
      etm_sch_ram_buf #(
          .DEPTH(NUM_SUBSCRIBERS),
          .WIDTH(SUB_IDX_W)
      ) u_link (
          .clk        (clk),
          .rst_n      (rst_n),
          .rd_en      (!phase && (l != 0 || pick_list == 2'd0)),
          .rd_addr    (pick_sub),
          .rd_data    (link_rd_data[l]),
          .wr_en      (stage_wr_en[l]),
          .wr_addr    (port_addr),
          .wr_data    (stage_wr_data[l]),
          .buf_wr_en  (stage_buf_en[l]),
          .buf_wr_addr(buf_addr),
          .buf_wr_data(stage_buf_data[l]),
          .buf_valid  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // Predecessor RAMs of the normal kinds take every link write with
      // address and data swapped, so they see the same write sequence.
      if (l != 0) begin : g_pred
        /* verilator lint_off PINCONNECTEMPTY */
        etm_sch_ram_buf #(
            .DEPTH(NUM_SUBSCRIBERS),
            .WIDTH(SUB_IDX_W)
        ) u_pred (
            .clk        (clk),
            .rst_n      (rst_n),
            .rd_en      (!phase),
            .rd_addr    (pick_sub),
            .rd_data    (pred_rd_data[l]),
            .wr_en      (stage_wr_en[l]),
            .wr_addr    (stage_wr_data[l]),
            .wr_data    (port_addr),
            .buf_wr_en  (stage_buf_en[l]),
            .buf_wr_addr(stage_buf_data[l]),
            .buf_wr_data(buf_addr),
            .buf_valid  ()
        );
        /* verilator lint_on PINCONNECTEMPTY */
      end else begin : g_no_pred
        assign pred_rd_data[l] = {SUB_IDX_W{1'b0}};
      end
    end
  endgenerate

  assign pred_rd_data[LIST_SLOTS-1] = {SUB_IDX_W{1'b0}};

  // ==========================================================================
  // Membership toggles, list copy
  // ==========================================================================
  wire [13:0]          edit_head_node = {{(14 - SUB_IDX_W) {1'b0}}, edit_head};
  wire [2:0]           app_word;
  wire [2:0]           rem_word;

  etm_sch_memb u_memb (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_active  (init_active),
      .init_addr    (init_addr),
      .rd_sub       (memb_rd_node),
      .rd_en        (memb_rd_en),
      .app_rd       (app_word),
      .rem_rd       (rem_word),
      .app_wr_en    (tog_app_wr_en),
      .app_wr_sub   (app_node),
      .app_wr_data  (tog_app_wr_data),
      .stage_wr_en  (tog_stage_wr_en),
      .stage_wr_sub (app_second_node),
      .stage_wr_data(tog_stage_wr_data),
      .rem_wr_en    (tog_rem_wr_en),
      .rem_wr_sub   (edit_head_node),
      .rem_wr_data  (tog_rem_wr_data)
  );

  assign memb_rd_data       = app_word ^ rem_word;

  // Every write inverts the bits of the kinds it changes in the word that
  // its writer read: the activations in phase 1, the head read in phase 0.
  assign tog_app_wr_en     = !init_active && !phase && (app_valid != 3'b000);
  assign tog_app_wr_data   = app_word ^ app_valid;
  assign tog_stage_wr_en   = !init_active && !phase && (app_second_valid != 3'b000);
  assign tog_stage_wr_data = second_app_word ^ app_second_valid;
  assign tog_rem_wr_en     = !init_active && (rem_toggle != 3'b000);
  assign tog_rem_wr_data   = rem_word ^ rem_toggle;

  // Outcome of the edit for the port level check: the edited list empties,
  // or the moved subscriber opens the other list. A removal or a move is
  // always an edit, so the late edit valid is left out. A clear of a normal
  // list also needs the other normal list empty after the edit, either
  // before it or by the unlink of its only member.
  wire edit_live  = phase && ne_q[edit_list][edit_group];
  wire other_gone = (edit_list == 2'd0) || !ne_q[move_list][edit_group] ||
                    (unlink_valid && unlink_alone);

  assign edit_clear = edit_live && edit_remove && edit_alone && other_gone;
  assign edit_set   = edit_live && move_valid && (move_list != edit_list);

  // ==========================================================================
  // Heads of the next candidate group
  // ==========================================================================
  // The banks are read at the alternate in phase 1. The alternate differs
  // from the candidate only when the candidate is the group of the decision
  // one slot ahead, whose heads and tails are then in the held registers.
  // The edit outcome and the choice of the alternate arrive late in phase 1,
  // so they are kept as flags, and phase 0 selects.
  reg  [NUM_LISTS-1:0] cand_ne_main;
  reg  [NUM_LISTS-1:0] cand_ne_other;
  reg                  cand_alt;
  reg                  cand_held;
  reg  [NUM_LISTS-1:0] cand_take_link;
  reg  [NUM_LISTS-1:0] cand_take_move;
  reg  [NUM_LISTS-1:0] cand_take_tail;
  reg  [NUM_LISTS-1:0] cand_clear;
  reg  [SUB_IDX_W-1:0] cand_link[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] cand_new_tail[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] cand_head[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] cand_tail[0:NUM_LISTS-1];
  reg  [NUM_LISTS-1:0] cand_ne;
  wire                 cand_same = (next_group == edit_group);
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_ne_main   <= {NUM_LISTS{1'b0}};
      cand_ne_other  <= {NUM_LISTS{1'b0}};
      cand_alt       <= 1'b0;
      cand_held      <= 1'b0;
      cand_take_link <= {NUM_LISTS{1'b0}};
      cand_take_move <= {NUM_LISTS{1'b0}};
      cand_take_tail <= {NUM_LISTS{1'b0}};
      cand_clear     <= {NUM_LISTS{1'b0}};
    end else if (phase) begin
      cand_alt  <= next_alt;
      cand_held <= (alt_group != next_group);
      for (c = 0; c < NUM_LISTS; c = c + 1) begin
        cand_ne_main[c]   <= ne_q[c][next_group];
        cand_ne_other[c]  <= ne_q[c][alt_group];
        cand_take_link[c] <= !next_alt && cand_same &&
                             ((edit_now && edit_list == c[1:0] && !edit_alone) ||
                              (unlink_now && move_list == c[1:0] && unlink_head && !unlink_tail));
        cand_take_move[c] <= !next_alt && cand_same && move_now && move_list == c[1:0] &&
                             !ne_q[c][edit_group];
        cand_take_tail[c] <= !next_alt && cand_same &&
                             ((edit_now && edit_list == c[1:0] && !edit_remove) ||
                              (move_now && move_list == c[1:0]) ||
                              (unlink_now && move_list == c[1:0] && unlink_tail && !unlink_head));
        cand_clear[c]     <= !next_alt && cand_same &&
                             ((edit_now && edit_list == c[1:0] && edit_alone && edit_remove) ||
                              (unlink_now && move_list == c[1:0] && unlink_alone));
      end
    end
  end

  always @(posedge clk) begin
    if (phase) begin
      for (c = 0; c < NUM_LISTS; c = c + 1) begin
        cand_link[c]     <= (edit_list == c[1:0]) ? edit_successor : unlink_succ;
        cand_new_tail[c] <= (edit_list == c[1:0] || !other_member[c]) ? edit_head : unlink_pred;
      end
    end
  end

  // Words of a list that was never written hold no defined value, so the
  // head and tail of an empty list are passed on as zero.
  always @(*) begin
    for (c = 0; c < NUM_LISTS; c = c + 1) begin
      cand_ne[c]   = cand_take_move[c] ||
                     (!cand_clear[c] && (cand_alt ? cand_ne_other[c] : cand_ne_main[c]));
      cand_head[c] = !cand_ne[c] ? {SUB_IDX_W{1'b0}} :
                     cand_take_move[c] ? edit_head :
                     cand_take_link[c] ? cand_link[c] :
                     (cand_held && !cand_alt) ? held_head[c] : check_head[c];
      cand_tail[c] = !cand_ne[c] ? {SUB_IDX_W{1'b0}} :
                     cand_take_tail[c] ? cand_new_tail[c] :
                     (cand_held && !cand_alt) ? held_tail[c] : check_tail[c];
    end
  end

  // The three lists are selected by name, because a two-bit list number
  // would index past the end of the three entries.
  wire pick_commit = !pick_prio && cand_ne[1];
  wire pick_excess = !pick_prio && !cand_ne[1];

  assign pick_list = pick_prio ? 2'd0 : (pick_commit ? 2'd1 : 2'd2);
  assign pick_ne   = pick_prio ? cand_ne[0] : (pick_commit || cand_ne[2]);

  assign pick_sub = pick_prio ? cand_head[0] : (pick_commit ? cand_head[1] : cand_head[2]);

  wire [SUB_IDX_W-1:0] pick_tail = pick_prio ? cand_tail[0] :
                                   (pick_commit ? cand_tail[1] : cand_tail[2]);

  wire   pick_app        = pick_prio ? app_valid[0] : (pick_excess ? app_valid[2] : app_valid[1]);
  wire   pick_app_second = pick_prio ? app_second_valid[0] :
                           (pick_excess ? app_second_valid[2] : app_second_valid[1]);
  wire   pick_join       = pick_app && (app_group == pick_group);
  wire   pick_join_second = pick_app_second && (app_second_group == pick_group);

  assign pick_head = {{(14 - SUB_IDX_W) {1'b0}}, pick_sub};

  // ==========================================================================
  // Held heads and tails
  // ==========================================================================
  // The heads and tails of the decision's group are kept with the appends of
  // the head read applied, for its edit and for a pick of the same group in
  // the next slot. A list of one member that an append joins in this cycle
  // has the appended subscriber as the successor of its head, because the
  // append's link is written only in the next cycle.
  reg join_first [0:NUM_LISTS-1];
  reg join_second[0:NUM_LISTS-1];

  always @(*) begin
    for (c = 0; c < NUM_LISTS; c = c + 1) begin
      join_first[c]  = app_valid[c] && (app_group == pick_group);
      join_second[c] = app_second_valid[c] && (app_second_group == pick_group);
    end
  end

  // Links of the head in the other normal list that appends of this cycle
  // write only later: the successor when the head is that list's tail or is
  // appended ahead of a second subscriber, and the predecessor when the head
  // itself is appended.
  wire                 other_ne    = pick_commit ? cand_ne[2] : cand_ne[1];
  wire [SUB_IDX_W-1:0] other_old   = pick_commit ? cand_tail[2] : cand_tail[1];
  wire                 other_first = pick_commit ? join_first[2] : join_first[1];
  wire                 other_last  = pick_commit ? join_second[2] : join_second[1];
  wire                 other_ends  = other_ne && (other_old == pick_sub);
  wire                 first_self  = other_first && (app_sub == pick_sub);
  wire                 second_self = other_last && (app_second_sub == pick_sub);

  always @(posedge clk) begin
    if (!phase) begin
      other_succ_fwd_q <= (other_ends && (other_first || other_last)) || (first_self && other_last);
      other_succ_sub_q <= (other_ends && other_first) ? app_sub : app_second_sub;
      other_pred_fwd_q <= first_self || second_self;
      other_pred_sub_q <= (second_self && other_first) ? app_sub : other_old;
    end
  end

  always @(posedge clk) begin
    if (!phase) begin
      edit_head          <= pick_sub;
      successor_joined_q <= pick_ne && (pick_tail == pick_sub) && (pick_join || pick_join_second);
      joined_sub_q       <= pick_join ? app_sub : app_second_sub;
      for (c = 0; c < NUM_LISTS; c = c + 1) begin
        held_tail[c] <= join_second[c] ? app_second_sub :
                        join_first[c] ? app_sub : cand_tail[c];
        held_head[c] <= cand_ne[c] ? cand_head[c] :
                        join_first[c] ? app_sub :
                        join_second[c] ? app_second_sub : cand_head[c];
      end
    end
  end

  // ==========================================================================
  // Non-empty update
  // ==========================================================================
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LIST_SLOTS; i = i + 1) begin
        ne_q[i] <= {NUM_GROUPS{1'b0}};
      end
    end else if (phase) begin
      if (move_now) begin
        ne_q[move_list][edit_group] <= 1'b1;
      end
      if (edit_now && edit_remove && edit_alone) begin
        ne_q[edit_list][edit_group] <= 1'b0;
      end
      if (unlink_now && unlink_alone) begin
        ne_q[move_list][edit_group] <= 1'b0;
      end
    end else begin
      for (i = 0; i < NUM_LISTS; i = i + 1) begin
        if (app_valid[i]) begin
          ne_q[i][app_group] <= 1'b1;
        end
        if (app_second_valid[i]) begin
          ne_q[i][app_second_group] <= 1'b1;
        end
      end
    end
  end

endmodule
