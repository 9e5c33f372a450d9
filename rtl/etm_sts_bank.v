// ============================================================================
// etm_sts_bank.v : one counter RAM with its update pipeline
// ============================================================================

module etm_sts_bank (
    clk,
    rst_n,
    init_valid,
    init_node,
    upd_valid,
    upd_node,
    upd_len,
    sw_valid,
    sw_node,
    sw_clear,
    sw_taken,
    ret_valid,
    ret_data
);

`include "etm_params.vh"
`include "etm_defs.vh"

  parameter integer DEPTH = 1024;

  localparam integer ADDR_W    = $clog2(DEPTH);
  localparam integer COUNTER_W = 64;
  localparam integer HALF_W    = COUNTER_W / 2;
  localparam integer ENTRY_W   = 2 * COUNTER_W;
  localparam integer OP_W      = 2;

  localparam [OP_W-1:0] OP_ADD   = 2'd0;
  localparam [OP_W-1:0] OP_READ  = 2'd1;
  localparam [OP_W-1:0] OP_CLEAR = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire init_valid;
  input wire [ADDR_W-1:0] init_node;
  input wire upd_valid;
  input wire [ADDR_W-1:0] upd_node;
  input wire [LEN_W-1:0] upd_len;
  input wire sw_valid;
  input wire [ADDR_W-1:0] sw_node;
  input wire sw_clear;
  output wire sw_taken;
  output wire ret_valid;
  output wire [ENTRY_W-1:0] ret_data;

  // ==========================================================================
  // Entry: traffic first, software in a spare cycle
  // ==========================================================================
  wire              s0_valid = upd_valid || sw_valid;
  wire [ADDR_W-1:0] s0_node  = upd_valid ? upd_node : sw_node;
  wire [OP_W-1:0]   s0_op    = upd_valid ? OP_ADD : (sw_clear ? OP_CLEAR : OP_READ);

  assign sw_taken = sw_valid && !upd_valid;

  // ==========================================================================
  // Counter RAM
  // ==========================================================================
  wire [ENTRY_W-1:0] ram_rd_data;
  wire               ram_wr_en;
  wire [ADDR_W-1:0]  ram_wr_addr;
  wire [ENTRY_W-1:0] ram_wr_data;

  etm_ram #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (s0_valid),
      .rd_addr(s0_node),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // ==========================================================================
  // Stage 1: low halves
  // ==========================================================================
  reg               s1_valid;
  reg [ADDR_W-1:0]  s1_node;
  reg [OP_W-1:0]    s1_op;
  reg [LEN_W-1:0]   s1_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  always @(posedge clk) begin
    s1_node <= s0_node;
    s1_op   <= s0_op;
    s1_len  <= upd_len;
  end

  // Later stages, declared here for forwarding
  reg               s2_valid;
  reg [ADDR_W-1:0]  s2_node;
  reg [OP_W-1:0]    s2_op;
  reg [HALF_W-1:0]  s2_packets_low;
  reg [HALF_W-1:0]  s2_bytes_low;
  reg               s2_packets_carry;
  reg               s2_bytes_carry;
  reg [HALF_W-1:0]  s2_packets_high_in;
  reg [HALF_W-1:0]  s2_bytes_high_in;
  reg               s2_high_late;
  reg [HALF_W-1:0]  s2_old_packets_low;
  reg [HALF_W-1:0]  s2_old_bytes_low;
  reg               s3_valid;
  reg [ADDR_W-1:0]  s3_node;
  reg               s3_return;
  reg [COUNTER_W-1:0] s3_packets;
  reg [COUNTER_W-1:0] s3_bytes;
  reg [ENTRY_W-1:0] s3_old;
  reg               s4_valid;
  reg [ADDR_W-1:0]  s4_node;
  reg [COUNTER_W-1:0] s4_packets;
  reg [COUNTER_W-1:0] s4_bytes;

  // An operation up to three cycles older has not reached the RAM when this
  // one read it. The newest match wins. The stage-2 operation has only its
  // low halves, so its high halves are taken one cycle later from stage 3.
  wire hit2 = s2_valid && (s2_node == s1_node);
  wire hit3 = s3_valid && (s3_node == s1_node);
  wire hit4 = s4_valid && (s4_node == s1_node);

  reg [COUNTER_W-1:0] s1_packets;
  reg [COUNTER_W-1:0] s1_bytes;

  always @(*) begin
    if (hit3) begin
      s1_packets = s3_packets;
      s1_bytes   = s3_bytes;
    end else if (hit4) begin
      s1_packets = s4_packets;
      s1_bytes   = s4_bytes;
    end else begin
      s1_packets = ram_rd_data[0+:COUNTER_W];
      s1_bytes   = ram_rd_data[COUNTER_W+:COUNTER_W];
    end
    if (hit2) begin
      s1_packets[HALF_W-1:0] = s2_packets_low;
      s1_bytes[HALF_W-1:0]   = s2_bytes_low;
    end
  end

  wire [HALF_W:0] packets_low_sum = {1'b0, s1_packets[HALF_W-1:0]} + 1'b1;
  wire [HALF_W:0] bytes_low_sum   = {1'b0, s1_bytes[HALF_W-1:0]} +
                                    {{(HALF_W + 1 - LEN_W) {1'b0}}, s1_len};

  // ==========================================================================
  // Stage 2: high halves
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    s2_node            <= s1_node;
    s2_op              <= s1_op;
    s2_packets_high_in <= s1_packets[COUNTER_W-1:HALF_W];
    s2_bytes_high_in   <= s1_bytes[COUNTER_W-1:HALF_W];
    s2_high_late       <= hit2;
    s2_old_packets_low <= s1_packets[HALF_W-1:0];
    s2_old_bytes_low   <= s1_bytes[HALF_W-1:0];
    case (s1_op)
      OP_ADD: begin
        s2_packets_low   <= packets_low_sum[HALF_W-1:0];
        s2_bytes_low     <= bytes_low_sum[HALF_W-1:0];
        s2_packets_carry <= packets_low_sum[HALF_W];
        s2_bytes_carry   <= bytes_low_sum[HALF_W];
      end
      OP_CLEAR: begin
        s2_packets_low   <= {HALF_W{1'b0}};
        s2_bytes_low     <= {HALF_W{1'b0}};
        s2_packets_carry <= 1'b0;
        s2_bytes_carry   <= 1'b0;
      end
      default: begin
        s2_packets_low   <= s1_packets[HALF_W-1:0];
        s2_bytes_low     <= s1_bytes[HALF_W-1:0];
        s2_packets_carry <= 1'b0;
        s2_bytes_carry   <= 1'b0;
      end
    endcase
  end

  wire [HALF_W-1:0] packets_high_in = s2_high_late ? s3_packets[COUNTER_W-1:HALF_W] :
                                      s2_packets_high_in;
  wire [HALF_W-1:0] bytes_high_in   = s2_high_late ? s3_bytes[COUNTER_W-1:HALF_W] :
                                      s2_bytes_high_in;
  wire              s2_clear        = (s2_op == OP_CLEAR);

  wire [HALF_W-1:0] packets_high = s2_clear ? {HALF_W{1'b0}} :
                                   packets_high_in + {{(HALF_W - 1) {1'b0}}, s2_packets_carry};
  wire [HALF_W-1:0] bytes_high   = s2_clear ? {HALF_W{1'b0}} :
                                   bytes_high_in + {{(HALF_W - 1) {1'b0}}, s2_bytes_carry};

  // ==========================================================================
  // Stage 3: write and return
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid  <= 1'b0;
      s3_return <= 1'b0;
    end else begin
      s3_valid  <= s2_valid;
      s3_return <= s2_valid && (s2_op != OP_ADD);
    end
  end

  always @(posedge clk) begin
    s3_node    <= s2_node;
    s3_packets <= {packets_high, s2_packets_low};
    s3_bytes   <= {bytes_high, s2_bytes_low};
    s3_old     <= {bytes_high_in, s2_old_bytes_low, packets_high_in, s2_old_packets_low};
  end

  assign ram_wr_en   = init_valid || s3_valid;
  assign ram_wr_addr = init_valid ? init_node : s3_node;
  assign ram_wr_data = init_valid ? {ENTRY_W{1'b0}} : {s3_bytes, s3_packets};

  assign ret_valid = s3_return;
  assign ret_data  = s3_old;

  // ==========================================================================
  // Stage 4: value written last cycle
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always @(posedge clk) begin
    s4_node    <= s3_node;
    s4_packets <= s3_packets;
    s4_bytes   <= s3_bytes;
  end

endmodule
