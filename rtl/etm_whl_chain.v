// ============================================================================
// etm_whl_chain.v : wheel cursor, drain and migration chains
// ============================================================================

module etm_whl_chain (
    clk,
    rst_n,
    init_done,
    now_slot,
    issue_detach_fine,
    issue_detach_coarse,
    exec_detach_fine,
    exec_detach_coarse,
    exec_drain,
    exec_move,
    exec_last,
    exec_detach_slot,
    relink_valid,
    relink_slot,
    tail_valid,
    head_word,
    tail_node,
    next_word,
    cursor_q,
    coarse_due_q,
    coarse_slot_q,
    due_q,
    drain_now_valid,
    drain_now_head,
    drain_now_tail,
    queued_now_valid,
    drain_at_cursor,
    move_valid_q,
    move_head_q,
    move_tail_q,
    move_busy
);

  parameter integer NUM_NODES = 256;

`include "etm_params.vh"
`include "etm_defs.vh"

  localparam integer NODE_W      = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam integer CYCLE_BITS  = $clog2(FINE_SLOT_CYCLES);
  localparam integer FINE_W      = $clog2(FINE_SLOTS);
  localparam integer COARSE_W    = $clog2(COARSE_SLOTS);
  localparam integer SLOT_W      = TIME_W - CYCLE_BITS;
  localparam integer LINK_W      = SLOT_W + NODE_W;
  localparam integer HALF_TURN_I = FINE_SLOTS / 2;
  localparam [FINE_W-1:0] HALF_TURN = HALF_TURN_I[FINE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire [SLOT_W-1:0] now_slot;

  input wire issue_detach_fine;
  input wire issue_detach_coarse;
  input wire exec_detach_fine;
  input wire exec_detach_coarse;
  input wire exec_drain;
  input wire exec_move;
  input wire exec_last;
  input wire [FINE_W-1:0] exec_detach_slot;
  input wire relink_valid;
  input wire [SLOT_W-1:0] relink_slot;

  input wire tail_valid;
  input wire [LINK_W-1:0] head_word;
  input wire [NODE_W-1:0] tail_node;
  input wire [LINK_W-1:0] next_word;

  output reg [SLOT_W-1:0] cursor_q;
  output reg coarse_due_q;
  output reg [COARSE_W-1:0] coarse_slot_q;
  output reg due_q;

  output wire drain_now_valid;
  output wire [NODE_W-1:0] drain_now_head;
  output wire [NODE_W-1:0] drain_now_tail;
  output wire queued_now_valid;
  output wire drain_at_cursor;

  output reg move_valid_q;
  output reg [LINK_W-1:0] move_head_q;
  output reg [NODE_W-1:0] move_tail_q;
  output wire move_busy;

  // ==========================================================================
  // Cursor and chains
  // ==========================================================================
  // cursor_q is the next fine slot to detach. It follows now_slot while the
  // tables are swept, so the first slot detached is the one due. A detached
  // fine list becomes the drain chain, or waits behind it as the next chain.
  // A detached coarse list becomes the migration chain.
  //
  // A coarse slot is migrated twice: half a turn ahead, when only its first
  // half fits the fine wheel and the rest goes back to it, and again when it
  // falls due. This gives every migrated entry half a turn of lead, so a full
  // coarse slot does not make the start of its turn late.
  reg              drain_valid_q;
  reg [NODE_W-1:0] drain_head_q;
  reg [NODE_W-1:0] drain_tail_q;
  reg [FINE_W-1:0] drain_slot_q;
  reg              queued_valid_q;
  reg [NODE_W-1:0] queued_head_q;
  reg [NODE_W-1:0] queued_tail_q;
  reg [FINE_W-1:0] queued_slot_q;

  wire [NODE_W-1:0] head_node = head_word[NODE_W-1:0];
  wire [NODE_W-1:0] next_node = next_word[NODE_W-1:0];

  // ==========================================================================
  // Chain state seen by the issue stage
  // ==========================================================================
  // A drain in the second stage hands its successor straight to the next
  // drain, so a chain drains at one entry per cycle. A detach in the second
  // stage is not seen here yet. A move waits for its successor to be
  // registered, which keeps the routing subtract off the table read path.
  wire exec_turn  = exec_drain && exec_last;

  assign drain_now_valid  = exec_turn ? queued_valid_q :
                            exec_drain ? 1'b1 : drain_valid_q;
  assign drain_now_head   = exec_turn ? queued_head_q :
                            exec_drain ? next_node : drain_head_q;
  assign drain_now_tail   = exec_turn ? queued_tail_q : drain_tail_q;
  assign queued_now_valid = exec_turn ? 1'b0 : queued_valid_q;

  // The cursor stops at the fine slot of a drain chain still held. Detaching
  // that list again would flip its epoch back to the chain's own, and a
  // retime would then unlink a chain entry from the list. Both compares
  // start from registers, so only the last select waits for exec_turn.
  wire [FINE_W-1:0] drain_now_slot  = exec_turn ? queued_slot_q : drain_slot_q;
  wire              drain_slot_hit  = (drain_slot_q == cursor_q[FINE_W-1:0]);
  wire              queued_slot_hit = (queued_slot_q == cursor_q[FINE_W-1:0]);

  assign drain_at_cursor  = exec_turn ? (queued_valid_q && queued_slot_hit) :
                                        (drain_now_valid && drain_slot_hit);

  assign move_busy        = exec_move ? !exec_last : move_valid_q;

  // ==========================================================================
  // Cursor and chain updates
  // ==========================================================================
  wire [SLOT_W-1:0] cursor_next = cursor_q + 1'b1;
  wire [SLOT_W-1:0] due_margin  = now_slot - cursor_q;
  wire              drain_fill  = exec_detach_fine && tail_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q       <= {SLOT_W{1'b0}};
      coarse_due_q   <= 1'b0;
      coarse_slot_q  <= {COARSE_W{1'b0}};
      due_q          <= 1'b0;
      drain_valid_q  <= 1'b0;
      drain_head_q   <= {NODE_W{1'b0}};
      drain_tail_q   <= {NODE_W{1'b0}};
      drain_slot_q   <= {FINE_W{1'b0}};
      queued_valid_q <= 1'b0;
      queued_head_q  <= {NODE_W{1'b0}};
      queued_tail_q  <= {NODE_W{1'b0}};
      queued_slot_q  <= {FINE_W{1'b0}};
      move_valid_q   <= 1'b0;
      move_head_q    <= {LINK_W{1'b0}};
      move_tail_q    <= {NODE_W{1'b0}};
    end else begin
      // A slot is due once now has reached its first cycle
      due_q <= !due_margin[SLOT_W-1];

      // The detach is the cursor's last select, because it arrives late
      if (!init_done) begin
        cursor_q <= now_slot;
      end
      if (issue_detach_fine) begin
        cursor_q <= cursor_next;
        if (cursor_next[FINE_W-1:0] == {FINE_W{1'b0}}) begin
          coarse_due_q  <= 1'b1;
          coarse_slot_q <= cursor_next[FINE_W+:COARSE_W];
        end
        if (cursor_next[FINE_W-1:0] == HALF_TURN) begin
          coarse_due_q  <= 1'b1;
          coarse_slot_q <= cursor_next[FINE_W+:COARSE_W] + 1'b1;
        end
      end
      if (issue_detach_coarse) begin
        coarse_due_q <= 1'b0;
      end

      // Drain chain and the chain queued behind it
      drain_valid_q  <= drain_now_valid;
      drain_head_q   <= drain_now_head;
      drain_tail_q   <= drain_now_tail;
      drain_slot_q   <= drain_now_slot;
      queued_valid_q <= queued_now_valid;
      if (drain_fill && !drain_now_valid) begin
        drain_valid_q <= 1'b1;
        drain_head_q  <= head_node;
        drain_tail_q  <= tail_node;
        drain_slot_q  <= exec_detach_slot;
      end else if (drain_fill) begin
        queued_valid_q <= 1'b1;
        queued_head_q  <= head_node;
        queued_tail_q  <= tail_node;
        queued_slot_q  <= exec_detach_slot;
      end

      // Migration chain
      if (exec_detach_coarse && tail_valid) begin
        move_valid_q <= 1'b1;
        move_head_q  <= head_word;
        move_tail_q  <= tail_node;
      end else if (exec_move) begin
        move_valid_q <= !exec_last;
        move_head_q  <= next_word;
      end else if (relink_valid) begin
        move_head_q[NODE_W+:SLOT_W] <= relink_slot;
      end
    end
  end

endmodule
