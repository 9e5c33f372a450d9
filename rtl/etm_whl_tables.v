// ============================================================================
// etm_whl_tables.v : wheel entry, link, head and tail tables
// ============================================================================

module etm_whl_tables (
    clk,
    rst_n,
    entry_rd_en,
    entry_rd_addr,
    entry_wr_en,
    entry_wr_addr,
    entry_wr_data,
    entry_word,
    next_rd_en,
    next_rd_addr,
    next_wr_en,
    next_wr_addr,
    next_wr_data,
    next_word,
    prev_rd_en,
    prev_rd_addr,
    prev_wr_en,
    prev_wr_addr,
    prev_wr_data,
    prev_word,
    head_rd_en,
    head_rd_addr,
    head_wr_en,
    head_wr_addr,
    head_wr_data,
    head_word,
    tail_rd_en,
    tail_rd_addr,
    tail_wr_en,
    tail_wr_addr,
    tail_wr_data,
    tail_word
);

  parameter integer NUM_NODES = 256;
  parameter integer LISTS     = 8192;
  parameter integer ENTRY_W   = 3;
  parameter integer LINK_W    = 36;

  localparam integer NODE_W = (NUM_NODES > 1) ? $clog2(NUM_NODES) : 1;
  localparam integer LIST_W = $clog2(LISTS);
  localparam integer PREV_W = NODE_W + 1;
  localparam integer TAIL_W = NODE_W + 2;

  input wire clk;
  input wire rst_n;

  input wire entry_rd_en;
  input wire [NODE_W-1:0] entry_rd_addr;
  input wire entry_wr_en;
  input wire [NODE_W-1:0] entry_wr_addr;
  input wire [ENTRY_W-1:0] entry_wr_data;
  output wire [ENTRY_W-1:0] entry_word;

  input wire next_rd_en;
  input wire [NODE_W-1:0] next_rd_addr;
  input wire next_wr_en;
  input wire [NODE_W-1:0] next_wr_addr;
  input wire [LINK_W-1:0] next_wr_data;
  output wire [LINK_W-1:0] next_word;

  input wire prev_rd_en;
  input wire [NODE_W-1:0] prev_rd_addr;
  input wire prev_wr_en;
  input wire [NODE_W-1:0] prev_wr_addr;
  input wire [PREV_W-1:0] prev_wr_data;
  output wire [PREV_W-1:0] prev_word;

  input wire head_rd_en;
  input wire [LIST_W-1:0] head_rd_addr;
  input wire head_wr_en;
  input wire [LIST_W-1:0] head_wr_addr;
  input wire [LINK_W-1:0] head_wr_data;
  output wire [LINK_W-1:0] head_word;

  input wire tail_rd_en;
  input wire [LIST_W-1:0] tail_rd_addr;
  input wire tail_wr_en;
  input wire [LIST_W-1:0] tail_wr_addr;
  input wire [TAIL_W-1:0] tail_wr_data;
  output wire [TAIL_W-1:0] tail_word;

  wire [ENTRY_W-1:0] entry_rd_data;
  wire [LINK_W-1:0]  next_rd_data;
  wire [PREV_W-1:0]  prev_rd_data;
  wire [LINK_W-1:0]  head_rd_data;
  wire [TAIL_W-1:0]  tail_rd_data;

  // ==========================================================================
  // RAMs
  // ==========================================================================
  etm_ram #(
      .DEPTH(NUM_NODES),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk    (clk),
      .rd_en  (entry_rd_en),
      .rd_addr(entry_rd_addr),
      .rd_data(entry_rd_data),
      .wr_en  (entry_wr_en),
      .wr_addr(entry_wr_addr),
      .wr_data(entry_wr_data)
  );

  etm_ram #(
      .DEPTH(NUM_NODES),
      .WIDTH(LINK_W)
  ) u_next_ram (
      .clk    (clk),
      .rd_en  (next_rd_en),
      .rd_addr(next_rd_addr),
      .rd_data(next_rd_data),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_data(next_wr_data)
  );

  etm_ram #(
      .DEPTH(NUM_NODES),
      .WIDTH(PREV_W)
  ) u_prev_ram (
      .clk    (clk),
      .rd_en  (prev_rd_en),
      .rd_addr(prev_rd_addr),
      .rd_data(prev_rd_data),
      .wr_en  (prev_wr_en),
      .wr_addr(prev_wr_addr),
      .wr_data(prev_wr_data)
  );

  etm_ram #(
      .DEPTH(LISTS),
      .WIDTH(LINK_W)
  ) u_head_ram (
      .clk    (clk),
      .rd_en  (head_rd_en),
      .rd_addr(head_rd_addr),
      .rd_data(head_rd_data),
      .wr_en  (head_wr_en),
      .wr_addr(head_wr_addr),
      .wr_data(head_wr_data)
  );

  etm_ram #(
      .DEPTH(LISTS),
      .WIDTH(TAIL_W)
  ) u_tail_ram (
      .clk    (clk),
      .rd_en  (tail_rd_en),
      .rd_addr(tail_rd_addr),
      .rd_data(tail_rd_data),
      .wr_en  (tail_wr_en),
      .wr_addr(tail_wr_addr),
      .wr_data(tail_wr_data)
  );

  // ==========================================================================
  // Write forwarding
  // ==========================================================================
  // A read issued in the cycle of a write to the same address returns the old
  // word, so the written word is kept for one cycle and used instead.
  reg                 entry_hit_q;
  reg  [ENTRY_W-1:0]  entry_written_q;
  reg                 next_hit_q;
  reg  [LINK_W-1:0]   next_written_q;
  reg                 prev_hit_q;
  reg  [PREV_W-1:0]   prev_written_q;
  reg                 head_hit_q;
  reg  [LINK_W-1:0]   head_written_q;
  reg                 tail_hit_q;
  reg  [TAIL_W-1:0]   tail_written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_hit_q <= 1'b0;
      next_hit_q  <= 1'b0;
      prev_hit_q  <= 1'b0;
      head_hit_q  <= 1'b0;
      tail_hit_q  <= 1'b0;
    end else begin
      entry_hit_q <= entry_rd_en && entry_wr_en && (entry_rd_addr == entry_wr_addr);
      next_hit_q  <= next_rd_en && next_wr_en && (next_rd_addr == next_wr_addr);
      prev_hit_q  <= prev_rd_en && prev_wr_en && (prev_rd_addr == prev_wr_addr);
      head_hit_q  <= head_rd_en && head_wr_en && (head_rd_addr == head_wr_addr);
      tail_hit_q  <= tail_rd_en && tail_wr_en && (tail_rd_addr == tail_wr_addr);
    end
  end

  always @(posedge clk) begin
    entry_written_q <= entry_wr_data;
    next_written_q  <= next_wr_data;
    prev_written_q  <= prev_wr_data;
    head_written_q  <= head_wr_data;
    tail_written_q  <= tail_wr_data;
  end

  assign entry_word = entry_hit_q ? entry_written_q : entry_rd_data;
  assign next_word  = next_hit_q ? next_written_q : next_rd_data;
  assign prev_word  = prev_hit_q ? prev_written_q : prev_rd_data;
  assign head_word  = head_hit_q ? head_written_q : head_rd_data;
  assign tail_word  = tail_hit_q ? tail_written_q : tail_rd_data;

endmodule
