// ============================================================================
// etm_sch_list_bank.v : heads and tails of one list kind
// ============================================================================

module etm_sch_list_bank #(
    parameter integer WIDTH = 14
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               phase,

    // Check read (phase 1), old tails of the appends (phase 0)
    input  wire [8:0]         check_group,
    input  wire [8:0]         first_group,
    input  wire [8:0]         second_group,
    output wire [WIDTH-1:0]   check_head,
    output wire [WIDTH-1:0]   check_tail,
    output wire [WIDTH-1:0]   first_tail,
    output wire [WIDTH-1:0]   second_tail,

    // First bank: pick edit (phase 1) and first append (phase 0)
    input  wire               head_first_wr_en,
    input  wire [8:0]         head_first_wr_group,
    input  wire [WIDTH-1:0]   head_first_wr_data,
    input  wire               tail_first_wr_en,
    input  wire [8:0]         tail_first_wr_group,
    input  wire [WIDTH-1:0]   tail_first_wr_data,

    // Second bank: second append (phase 0)
    input  wire               head_second_wr_en,
    input  wire [8:0]         head_second_wr_group,
    input  wire [WIDTH-1:0]   head_second_wr_data,
    input  wire               tail_second_wr_en,
    input  wire [8:0]         tail_second_wr_group,
    input  wire [WIDTH-1:0]   tail_second_wr_data
);

`include "etm_params.vh"

  // ==========================================================================
  // Live-value tables
  // ==========================================================================
  // A set bit names the second bank as the holder of the current word.
  reg [NUM_GROUPS-1:0] head_live_q;
  reg [NUM_GROUPS-1:0] tail_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_live_q <= {NUM_GROUPS{1'b0}};
      tail_live_q <= {NUM_GROUPS{1'b0}};
    end else begin
      if (head_first_wr_en) begin
        head_live_q[head_first_wr_group] <= 1'b0;
      end
      if (head_second_wr_en) begin
        head_live_q[head_second_wr_group] <= 1'b1;
      end
      if (tail_first_wr_en) begin
        tail_live_q[tail_first_wr_group] <= 1'b0;
      end
      if (tail_second_wr_en) begin
        tail_live_q[tail_second_wr_group] <= 1'b1;
      end
    end
  end

  // The bank is chosen as the word stood at the start of the read cycle,
  // which is also the word the RAM returns.
  wire [8:0] near_group = phase ? check_group : first_group;
  reg        head_sel_q;
  reg        near_sel_q;
  reg        far_sel_q;

  always @(posedge clk) begin
    if (phase) begin
      head_sel_q <= head_live_q[check_group];
    end
    near_sel_q <= tail_live_q[near_group];
    if (!phase) begin
      far_sel_q <= tail_live_q[second_group];
    end
  end

  // ==========================================================================
  // Head banks
  // ==========================================================================
  wire [WIDTH-1:0] head_first_data;
  wire [WIDTH-1:0] head_second_data;

  etm_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(WIDTH)
  ) u_head_first (
      .clk    (clk),
      .rd_en  (phase),
      .rd_addr(check_group),
      .rd_data(head_first_data),
      .wr_en  (head_first_wr_en),
      .wr_addr(head_first_wr_group),
      .wr_data(head_first_wr_data)
  );

  etm_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(WIDTH)
  ) u_head_second (
      .clk    (clk),
      .rd_en  (phase),
      .rd_addr(check_group),
      .rd_data(head_second_data),
      .wr_en  (head_second_wr_en),
      .wr_addr(head_second_wr_group),
      .wr_data(head_second_wr_data)
  );

  assign check_head = head_sel_q ? head_second_data : head_first_data;

  // ==========================================================================
  // Tail banks
  // ==========================================================================
  // The near copy serves the check in phase 1 and the first append in
  // phase 0, the far copy the second append.
  wire [WIDTH-1:0] near_first_data;
  wire [WIDTH-1:0] near_second_data;
  wire [WIDTH-1:0] far_first_data;
  wire [WIDTH-1:0] far_second_data;

  etm_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(WIDTH)
  ) u_tail_near_first (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(near_group),
      .rd_data(near_first_data),
      .wr_en  (tail_first_wr_en),
      .wr_addr(tail_first_wr_group),
      .wr_data(tail_first_wr_data)
  );

  etm_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(WIDTH)
  ) u_tail_near_second (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(near_group),
      .rd_data(near_second_data),
      .wr_en  (tail_second_wr_en),
      .wr_addr(tail_second_wr_group),
      .wr_data(tail_second_wr_data)
  );

  etm_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(WIDTH)
  ) u_tail_far_first (
      .clk    (clk),
      .rd_en  (!phase),
      .rd_addr(second_group),
      .rd_data(far_first_data),
      .wr_en  (tail_first_wr_en),
      .wr_addr(tail_first_wr_group),
      .wr_data(tail_first_wr_data)
  );

  etm_ram #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(WIDTH)
  ) u_tail_far_second (
      .clk    (clk),
      .rd_en  (!phase),
      .rd_addr(second_group),
      .rd_data(far_second_data),
      .wr_en  (tail_second_wr_en),
      .wr_addr(tail_second_wr_group),
      .wr_data(tail_second_wr_data)
  );

  wire [WIDTH-1:0] near_tail = near_sel_q ? near_second_data : near_first_data;

  assign check_tail  = near_tail;
  assign first_tail  = near_tail;
  assign second_tail = far_sel_q ? far_second_data : far_first_data;

endmodule
