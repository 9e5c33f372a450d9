// ============================================================================
// etm_cfg_closed.v : lists of nodes closed by configuration errors
// ============================================================================

module etm_cfg_closed (
    clk,
    rst_n,
    close_valid,
    close_index,
    open_valid,
    open_level,
    open_index,
    lost_clear,
    list_valid,
    list_index,
    lost_count
);

  `include "etm_params.vh"
  `include "etm_defs.vh"

  localparam integer ENTRIES = CLOSED_LEVELS * CLOSED_SLOTS;
  localparam [CLOSED_LOST_W-1:0] LOST_MAX = {CLOSED_LOST_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [CLOSED_LEVELS-1:0] close_valid;
  input wire [CLOSED_LEVELS*ECC_ADDR_W-1:0] close_index;
  input wire open_valid;
  input wire [1:0] open_level;
  input wire [ECC_ADDR_W-1:0] open_index;
  input wire lost_clear;
  output wire [ENTRIES-1:0] list_valid;
  output wire [ENTRIES*ECC_ADDR_W-1:0] list_index;
  output reg [CLOSED_LOST_W-1:0] lost_count;

  // ==========================================================================
  // One list per level
  // ==========================================================================
  // A closing takes the lowest free slot unless its node is listed already.
  // A closing and an opening of one node in one cycle leave it listed,
  // because refusing its descriptors is the safe side.
  wire [CLOSED_LEVELS-1:0] level_lost;

  genvar l;
  genvar s;
  generate
    for (l = 0; l < CLOSED_LEVELS; l = l + 1) begin : g_level
      localparam [1:0] LEVEL = l;

      wire [ECC_ADDR_W-1:0] new_index = close_index[l*ECC_ADDR_W+:ECC_ADDR_W];
      wire [CLOSED_SLOTS-1:0] slot_valid = list_valid[l*CLOSED_SLOTS+:CLOSED_SLOTS];
      wire [CLOSED_SLOTS-1:0] slot_hit;
      wire [CLOSED_SLOTS-1:0] slot_open;
      wire [CLOSED_SLOTS-1:0] slot_free = ~slot_valid;
      wire [CLOSED_SLOTS-1:0] slot_take = slot_free & (~slot_free + 1'b1);
      wire                    opening = open_valid && (open_level == LEVEL) &&
                                        !(close_valid[l] && new_index == open_index);
      wire insert = close_valid[l] && !(|slot_hit);

      for (s = 0; s < CLOSED_SLOTS; s = s + 1) begin : g_slot
        localparam integer ENTRY = l * CLOSED_SLOTS + s;
        reg                  valid_q;
        reg [ECC_ADDR_W-1:0] index_q;

        assign slot_hit[s]  = valid_q && (index_q == new_index);
        assign slot_open[s] = opening && valid_q && (index_q == open_index);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid_q <= 1'b0;
          end else if (insert && slot_take[s]) begin
            valid_q <= 1'b1;
          end else if (slot_open[s]) begin
            valid_q <= 1'b0;
          end
        end

        always @(posedge clk) begin
          if (insert && slot_take[s]) begin
            index_q <= new_index;
          end
        end

        assign list_valid[ENTRY] = valid_q;
        assign list_index[ENTRY*ECC_ADDR_W+:ECC_ADDR_W] = index_q;
      end

      assign level_lost[l] = insert && !(|slot_free);
    end
  endgenerate

  // ==========================================================================
  // Closings not listed
  // ==========================================================================
  reg [1:0] lost_sum;

  always @* begin
    lost_sum = {1'b0, level_lost[0]} + {1'b0, level_lost[1]} + {1'b0, level_lost[2]};
  end

  wire [CLOSED_LOST_W:0] lost_next = {1'b0, lost_count} + {{(CLOSED_LOST_W - 1) {1'b0}}, lost_sum};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_count <= {CLOSED_LOST_W{1'b0}};
    end else if (lost_clear) begin
      lost_count <= {{(CLOSED_LOST_W - 2) {1'b0}}, lost_sum};
    end else if (lost_next[CLOSED_LOST_W]) begin
      lost_count <= LOST_MAX;
    end else begin
      lost_count <= lost_next[CLOSED_LOST_W-1:0];
    end
  end

endmodule
