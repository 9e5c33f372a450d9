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

    // Pick edit (phase 1)
    input  wire                  edit_valid,
    input  wire                  edit_remove,
    input  wire [8:0]            edit_group,
    input  wire [1:0]            edit_list,
    input  wire                  move_valid,
    input  wire [1:0]            move_list,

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
    output wire                  head_excess_toggle,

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
  // Head and tail flops
  // ==========================================================================
  reg [SUB_IDX_W-1:0] head_q[0:LIST_SLOTS*NUM_GROUPS-1];
  reg [SUB_IDX_W-1:0] tail_q[0:LIST_SLOTS*NUM_GROUPS-1];
  reg [NUM_GROUPS-1:0] ne_q[0:LIST_SLOTS-1];

  assign list_ne_prio   = ne_q[0];
  assign list_ne_commit = ne_q[1];
  assign list_ne_excess = ne_q[2];

  wire [10:0] edit_slot = {edit_list, edit_group};
  wire [SUB_IDX_W-1:0] pick_sub;

  // ==========================================================================
  // Link RAMs
  // ==========================================================================
  wire [SUB_IDX_W-1:0] link_rd_data[0:LIST_SLOTS-1];

  assign link_rd_data[LIST_SLOTS-1] = {SUB_IDX_W{1'b0}};
  reg                  link_wr_en  [0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] link_wr_addr[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] link_wr_data[0:NUM_LISTS-1];
  reg                  first_link  [0:NUM_LISTS-1];
  reg                  second_link [0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] second_link_addr[0:NUM_LISTS-1];
  wire [NUM_LISTS-1:0] link_held;
  wire [SUB_IDX_W-1:0] app_second_sub = app_second_node[SUB_IDX_W-1:0];
  wire                 app_same_group = (app_second_group == app_group);

  genvar l;
  generate
    for (l = 0; l < NUM_LISTS; l = l + 1) begin : g_list
      // The second append's link waits in the buffer when the first append
      // writes a link of the same kind in that cycle.
      etm_sch_ram_buf #(
          .DEPTH(NUM_SUBSCRIBERS),
          .WIDTH(SUB_IDX_W)
      ) u_link (
          .clk        (clk),
          .rst_n      (rst_n),
          .rd_en      (!phase && pick_list == l),
          .rd_addr    (pick_sub),
          .rd_data    (link_rd_data[l]),
          .wr_en      (link_wr_en[l]),
          .wr_addr    (link_wr_addr[l]),
          .wr_data    (link_wr_data[l]),
          .buf_wr_en  (first_link[l] && second_link[l]),
          .buf_wr_addr(second_link_addr[l]),
          .buf_wr_data(app_second_sub),
          .buf_valid  (link_held[l])
      );
    end
  endgenerate

  // ==========================================================================
  // Membership toggles, list copy
  // ==========================================================================
  reg  [SUB_IDX_W-1:0] edit_head;
  wire [13:0]          edit_head_node = {{(14 - SUB_IDX_W) {1'b0}}, edit_head};
  wire [2:0]           app_word;
  wire [2:0]           rem_word;
  reg  [2:0]           rem_toggle;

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
  assign head_excess_toggle = app_word[2];

  // Every write inverts the bits of the kinds it changes in the word that
  // its writer read: the activations in phase 1, the head read in phase 0.
  assign tog_app_wr_en     = !init_active && !phase && (app_valid != 3'b000);
  assign tog_app_wr_data   = app_word ^ app_valid;
  assign tog_stage_wr_en   = !init_active && !phase && (app_second_valid != 3'b000);
  assign tog_stage_wr_data = second_app_word ^ app_second_valid;
  assign tog_rem_wr_en     = !init_active && (rem_toggle != 3'b000);
  assign tog_rem_wr_data   = rem_word ^ rem_toggle;

  // ==========================================================================
  // Edit decode
  // ==========================================================================
  reg  [SUB_IDX_W-1:0] edit_tail;
  wire                 edit_alone = (edit_head == edit_tail);
  wire                 edit_now   = phase && edit_valid && ne_q[edit_list][edit_group];
  wire [SUB_IDX_W-1:0] app_sub    = app_node[SUB_IDX_W-1:0];
  wire                 move_now   = phase && move_valid && ne_q[edit_list][edit_group] &&
                                    (move_list != edit_list);
  wire [10:0]          move_slot  = {move_list, edit_group};

  reg  [NUM_LISTS-1:0] edit_link;

  integer k;
  reg [1:0] kl;

  always @(*) begin
    for (k = 0; k < NUM_LISTS; k = k + 1) begin
      kl              = k[1:0];
      edit_link[k]    = 1'b0;
      rem_toggle[k]   = 1'b0;

      // The second append follows the first when both join one list of one
      // group, so its link is written at the first subscriber.
      first_link[k]       = !init_active && !phase && app_valid[k] && ne_q[k][app_group];
      second_link_addr[k] = (app_valid[k] && app_same_group) ? app_sub :
                                                               tail_q[{k[1:0], app_second_group}];
      second_link[k]      = !init_active && !phase && app_second_valid[k] &&
                            ((app_valid[k] && app_same_group) || ne_q[k][app_second_group]);

      if (phase) begin
        // Addresses and data follow the list numbers alone, so that only the
        // enables wait for the outcome of the pick.
        if (edit_now && edit_list == kl) begin
          edit_link[k]  = !edit_remove && !edit_alone;
          rem_toggle[k] = edit_remove;
        end else if (move_now && move_list == kl) begin
          edit_link[k]  = ne_q[k][edit_group];
          rem_toggle[k] = 1'b1;
        end
        link_wr_en[k]   = edit_link[k];
        link_wr_addr[k] = (edit_list == kl) ? edit_tail : tail_q[{k[1:0], edit_group}];
        link_wr_data[k] = edit_head;
      end else begin
        link_wr_en[k]   = first_link[k] || second_link[k];
        link_wr_addr[k] = first_link[k] ? tail_q[{k[1:0], app_group}] : second_link_addr[k];
        link_wr_data[k] = first_link[k] ? app_sub : app_second_sub;
      end
    end
  end

  // A link buffer that the edit of the service cycle does not empty holds
  // back the service of that cycle.
  assign act_withhold = phase && ((link_held & edit_link) != {NUM_LISTS{1'b0}});

  // Outcome of the edit for the port level check: the edited list empties,
  // or the moved subscriber opens the other list. A removal or a move is
  // always an edit, so the late edit valid is left out.
  wire edit_live = phase && ne_q[edit_list][edit_group];

  assign edit_clear = edit_live && edit_remove && edit_alone;
  assign edit_set   = edit_live && move_valid && (move_list != edit_list);

  // ==========================================================================
  // Heads of the next candidate group
  // ==========================================================================
  // The heads and list state of the candidate group are taken in phase 1,
  // so the pick in phase 0 selects from registers. The tail of the picked
  // list is taken in phase 0 with the append of that cycle applied, for the
  // edit in phase 1. The alternate group is never the edited one, so its
  // heads are taken plain, and the choice is made here to keep the mux off
  // the head read.
  reg  [SUB_IDX_W-1:0] cand_main [0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] cand_other[0:NUM_LISTS-1];
  reg  [SUB_IDX_W-1:0] cand_link [0:NUM_LISTS-1];
  reg  [NUM_LISTS-1:0] cand_ne_main;
  reg  [NUM_LISTS-1:0] cand_ne_other;
  reg                  cand_alt;
  reg  [NUM_LISTS-1:0] cand_take_link;
  reg  [NUM_LISTS-1:0] cand_take_move;
  reg  [NUM_LISTS-1:0] cand_clear;
  reg  [SUB_IDX_W-1:0] cand_head[0:NUM_LISTS-1];
  reg  [NUM_LISTS-1:0] cand_ne;
  wire                 cand_same = (next_group == edit_group);
  integer c;

  // The edit outcome and the choice of the alternate arrive late in phase 1,
  // so the candidate keeps every possible head and the outcome as flags, and
  // phase 0 selects.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_ne_main   <= {NUM_LISTS{1'b0}};
      cand_ne_other  <= {NUM_LISTS{1'b0}};
      cand_alt       <= 1'b0;
      cand_take_link <= {NUM_LISTS{1'b0}};
      cand_take_move <= {NUM_LISTS{1'b0}};
      cand_clear     <= {NUM_LISTS{1'b0}};
    end else if (phase) begin
      cand_alt <= next_alt;
      for (c = 0; c < NUM_LISTS; c = c + 1) begin
        cand_ne_main[c]   <= ne_q[c][next_group];
        cand_ne_other[c]  <= ne_q[c][alt_group];
        cand_take_link[c] <= !next_alt && cand_same && edit_now && edit_list == c[1:0] &&
                             !edit_alone;
        cand_take_move[c] <= !next_alt && cand_same && move_now && move_list == c[1:0] &&
                             !ne_q[c][edit_group];
        cand_clear[c]     <= !next_alt && cand_same && edit_now && edit_list == c[1:0] &&
                             edit_alone && edit_remove;
      end
    end
  end

  always @(posedge clk) begin
    if (phase) begin
      for (c = 0; c < NUM_LISTS; c = c + 1) begin
        cand_main[c]  <= head_q[{c[1:0], next_group}];
        cand_other[c] <= head_q[{c[1:0], alt_group}];
        cand_link[c]  <= link_rd_data[c];
      end
    end
  end

  always @(*) begin
    for (c = 0; c < NUM_LISTS; c = c + 1) begin
      cand_ne[c]   = cand_take_move[c] ||
                     (!cand_clear[c] && (cand_alt ? cand_ne_other[c] : cand_ne_main[c]));
      cand_head[c] = cand_take_move[c] ? edit_head :
                     cand_take_link[c] ? cand_link[c] :
                     cand_alt ? cand_other[c] : cand_main[c];
    end
  end

  // The three lists are selected by name, because a two-bit list number
  // would index past the end of the three entries.
  wire pick_commit = !pick_prio && cand_ne[1];
  wire pick_excess = !pick_prio && !cand_ne[1];

  assign pick_list = pick_prio ? 2'd0 : (pick_commit ? 2'd1 : 2'd2);
  assign pick_ne   = pick_prio ? cand_ne[0] : (pick_commit || cand_ne[2]);
  assign pick_sub  = pick_prio ? cand_head[0] : (pick_commit ? cand_head[1] : cand_head[2]);

  wire   pick_app  = pick_prio ? app_valid[0] : (pick_excess ? app_valid[2] : app_valid[1]);
  wire   pick_app_second = pick_prio ? app_second_valid[0] :
                           (pick_excess ? app_second_valid[2] : app_second_valid[1]);

  assign pick_head = {{(14 - SUB_IDX_W) {1'b0}}, pick_sub};

  always @(posedge clk) begin
    if (!phase) begin
      edit_head <= pick_sub;
      edit_tail <= (pick_app_second && app_second_group == pick_group) ? app_second_sub :
                   (pick_app && app_group == pick_group) ? app_sub :
                   tail_q[{pick_list, pick_group}];
    end
  end

  // ==========================================================================
  // Head and tail update
  // ==========================================================================
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < LIST_SLOTS * NUM_GROUPS; i = i + 1) begin
        head_q[i] <= {SUB_IDX_W{1'b0}};
        tail_q[i] <= {SUB_IDX_W{1'b0}};
      end
      for (i = 0; i < LIST_SLOTS; i = i + 1) begin
        ne_q[i] <= {NUM_GROUPS{1'b0}};
      end
    end else if (phase) begin
      // A subscriber whose committed state no longer matches its normal list
      // moves to the other one within the same edit.
      if (move_now) begin
        tail_q[move_slot] <= edit_head;
        if (!ne_q[move_list][edit_group]) begin
          head_q[move_slot]           <= edit_head;
          ne_q[move_list][edit_group] <= 1'b1;
        end
      end
      if (edit_now) begin
        if (edit_remove) begin
          if (edit_alone) begin
            ne_q[edit_list][edit_group] <= 1'b0;
          end else begin
            head_q[edit_slot] <= link_rd_data[edit_list];
          end
        end else if (!edit_alone) begin
          head_q[edit_slot] <= link_rd_data[edit_list];
          tail_q[edit_slot] <= edit_head;
        end
      end
    end else begin
      for (i = 0; i < NUM_LISTS; i = i + 1) begin
        if (app_valid[i]) begin
          tail_q[{i[1:0], app_group}] <= app_sub;
          if (!ne_q[i][app_group]) begin
            head_q[{i[1:0], app_group}] <= app_sub;
            ne_q[i][app_group]          <= 1'b1;
          end
        end
        if (app_second_valid[i]) begin
          tail_q[{i[1:0], app_second_group}] <= app_second_sub;
          if (!ne_q[i][app_second_group] && !(app_valid[i] && app_same_group)) begin
            head_q[{i[1:0], app_second_group}] <= app_second_sub;
            ne_q[i][app_second_group]          <= 1'b1;
          end
        end
      end
    end
  end

endmodule
