// ============================================================================
// etm_sch_port_find.v : round-robin group search of one port and band
// ============================================================================

module etm_sch_port_find (
    // Band bits of the port's groups, and the groups at or above its pointer
    input  wire [511:0]                    request,
    input  wire [511:0]                    pointer,

    // Group of the last pick, left out of the alternate
    input  wire [31:0]                     picked_block,
    input  wire [31:0]                     picked_later,
    input  wire [15:0]                     picked_slice,
    input  wire [15:0]                     picked_above,

    output wire                            found,
    output wire [8:0]                      group,
    output wire                            wrap,
    output wire                            alt_found,
    output wire [8:0]                      alt_group,
    output wire                            alt_wrap,
    output reg  [15:0]                     picked_request
);

`include "etm_params.vh"

  localparam integer BLOCK_W    = 16;
  localparam integer NUM_BLOCKS = NUM_GROUPS / BLOCK_W;

  integer b;

  // ==========================================================================
  // Search helpers
  // ==========================================================================
  // First set bit of 16, from four nibbles
  function automatic [3:0] first16(input [15:0] bits);
    reg [2:0] nibble_any;
    reg [1:0] nibble_first[0:3];
    reg [1:0] nibble;
    integer   n;
    begin
      for (n = 0; n < 4; n = n + 1) begin
        nibble_first[n] = bits[4*n]     ? 2'd0 :
                          bits[4*n + 1] ? 2'd1 :
                          bits[4*n + 2] ? 2'd2 : 2'd3;
      end
      for (n = 0; n < 3; n = n + 1) begin
        nibble_any[n] = |bits[4*n+:4];
      end
      nibble  = nibble_any[0] ? 2'd0 :
                nibble_any[1] ? 2'd1 :
                nibble_any[2] ? 2'd2 : 2'd3;
      first16 = {nibble, nibble_first[nibble]};
    end
  endfunction

  // Lowest set bit of 32 as a one-hot, by a prefix OR in five steps
  function automatic [NUM_BLOCKS-1:0] lowest(input [NUM_BLOCKS-1:0] bits);
    reg [NUM_BLOCKS-1:0] below;
    begin
      below  = bits << 1;
      below  = below | (below << 1);
      below  = below | (below << 2);
      below  = below | (below << 4);
      below  = below | (below << 8);
      below  = below | (below << 16);
      lowest = bits & ~below;
    end
  endfunction

  function automatic [4:0] block_number(input [NUM_BLOCKS-1:0] one_hot);
    integer i;
    begin
      block_number = 5'd0;
      for (i = 0; i < NUM_BLOCKS; i = i + 1) begin
        if (one_hot[i]) begin
          block_number = block_number | i[4:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Blocks of 16 groups
  // ==========================================================================
  reg [NUM_BLOCKS-1:0]   block_any;
  reg [4*NUM_BLOCKS-1:0] block_first;
  reg [NUM_BLOCKS-1:0] block_full;
  reg [NUM_BLOCKS-1:0] block_part;

  // The pointer mask holds the groups at or above the pointer, so a block is
  // either wholly in it, wholly out, or the one block it starts inside.
  always @(*) begin
    for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
      block_any[b]   = |request[b*BLOCK_W+:BLOCK_W];
      block_first[b*4+:4] = first16(request[b*BLOCK_W+:BLOCK_W]);
      block_full[b]  = pointer[b*BLOCK_W];
      block_part[b]  = pointer[b*BLOCK_W+BLOCK_W-1] && !pointer[b*BLOCK_W];
    end
  end

  // Requests at or above the pointer inside its block
  reg [BLOCK_W-1:0] part_request;

  always @(*) begin
    part_request = {BLOCK_W{1'b0}};
    for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
      part_request = part_request |
                     (request[b*BLOCK_W+:BLOCK_W] & pointer[b*BLOCK_W+:BLOCK_W] &
                      {BLOCK_W{block_part[b]}});
    end
  end

  // First bit of the block that a one-hot names
  function automatic [3:0] first_of(input [NUM_BLOCKS-1:0] one_hot,
                                    input [4*NUM_BLOCKS-1:0] firsts);
    integer i;
    begin
      first_of = 4'd0;
      for (i = 0; i < NUM_BLOCKS; i = i + 1) begin
        first_of = first_of | (firsts[i*4+:4] & {4{one_hot[i]}});
      end
    end
  endfunction

  // ==========================================================================
  // Candidate
  // ==========================================================================
  // First at or above the pointer: in the pointer's own block, then in the
  // blocks wholly above it, else the first request from group 0.
  wire                  part_any   = |part_request;
  wire [3:0]            part_first = first16(part_request);
  wire [NUM_BLOCKS-1:0] full_hits  = block_any & block_full;
  wire                  full_any   = |full_hits;
  wire [NUM_BLOCKS-1:0] full_pick  = lowest(full_hits);
  wire [NUM_BLOCKS-1:0] low_pick   = lowest(block_any);

  wire [NUM_BLOCKS-1:0] wide_pick  = full_any ? full_pick : low_pick;

  assign found = |block_any;
  assign wrap  = !part_any && !full_any;
  assign group = part_any ? {block_number(block_part), part_first} :
                            {block_number(wide_pick), first_of(wide_pick, block_first)};

  // ==========================================================================
  // Alternate
  // ==========================================================================
  // Leaving out a group that is not the candidate changes no first bit, so
  // the alternate differs only when the candidate is the picked group. It is
  // then the next request after that group, wrapping, which is found from
  // the picked group's block alone and the block bits of the candidate.
  always @(*) begin
    picked_request = {BLOCK_W{1'b0}};
    for (b = 0; b < NUM_BLOCKS; b = b + 1) begin
      picked_request = picked_request |
                       (request[b*BLOCK_W+:BLOCK_W] & {BLOCK_W{picked_block[b]}});
    end
  end

  wire [BLOCK_W-1:0]    picked_below  = ~(picked_above | picked_slice);
  wire [NUM_BLOCKS-1:0] blocks_below  = ~(picked_later | picked_block);
  wire [BLOCK_W-1:0]    above_request = picked_request & picked_above;
  wire                  above_any     = |above_request;
  wire [3:0]            above_first   = first16(above_request);
  wire                  rest_any      = |(picked_request & ~picked_slice);
  wire [NUM_BLOCKS-1:0] later_hits    = block_any & picked_later;
  wire                  later_any     = |later_hits;
  wire [NUM_BLOCKS-1:0] later_pick    = lowest(later_hits);
  wire [NUM_BLOCKS-1:0] rest_blocks   = (block_any & ~picked_block) |
                                        (picked_block & {NUM_BLOCKS{rest_any}});
  wire [NUM_BLOCKS-1:0] rest_pick     = lowest(rest_blocks);
  wire [NUM_BLOCKS-1:0] next_pick     = later_any ? later_pick : rest_pick;

  wire [8:0] next_group = above_any ? {block_number(picked_block), above_first} :
                                      {block_number(next_pick), first_of(next_pick, block_first)};

  // Whether the candidate is the picked group, from the block bits rather
  // than the candidate's number, to keep the compare off the end of the
  // search
  wire picked_first = |(picked_request & picked_slice) && !(|(picked_request & picked_below));
  wire low_hit      = !(|(block_any & blocks_below));
  wire full_hit     = |(block_full & picked_block) && !(|(full_hits & blocks_below));
  wire part_hit     = |(block_part & picked_block) && |(part_request & picked_slice) &&
                      !(|(part_request & picked_below));
  wire picked_hit   = part_any ? part_hit : (picked_first && (full_any ? full_hit : low_hit));

  assign alt_found = |rest_blocks;
  assign alt_group = picked_hit ? next_group : group;
  assign alt_wrap  = wrap || (picked_hit && !above_any && !later_any);

endmodule
