// ============================================================================
// tb_etm_cfg_unit.sv : table port stub with random completion
// ============================================================================

module tb_etm_cfg_unit #(
    parameter bit CAN_REFUSE = 1'b0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [63:0]  cycle,
    input  logic         valid,
    input  logic         write,
    input  logic [3:0]   id,
    input  logic [15:0]  index,
    input  logic [127:0] wdata,
    input  logic [15:0]  recip_peak,
    input  logic [15:0]  recip_commit,
    output logic         done,
    output logic         busy,
    output logic [127:0] rdata
);

  import tb_etm_cfg_pkg::*;

  int unsigned min_delay = 0;
  int unsigned max_delay = 4;
  int unsigned refuse_percent = 0;

  table_request_t requests[$];
  table_request_t current;

  typedef enum int {
    IDLE,
    WAIT,
    DROP
  } stub_state_t;

  stub_state_t state;
  int unsigned remaining;

  // Busy and read data carry noise outside the done cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      done  <= 1'b0;
      busy  <= 1'b0;
      rdata <= '0;
    end else begin
      done  <= 1'b0;
      busy  <= $urandom;
      rdata <= {$urandom, $urandom, $urandom, $urandom};
      case (state)
        IDLE: begin
          if (valid) begin
            current.start_cycle  = cycle;
            current.write        = write;
            current.id           = id;
            current.index        = index;
            current.wdata        = wdata;
            current.recip_peak   = recip_peak;
            current.recip_commit = recip_commit;
            current.rdata        = {$urandom, $urandom, $urandom, $urandom};
            current.busy         = CAN_REFUSE && write && ($urandom_range(99, 0) < refuse_percent);
            remaining = $urandom_range(max_delay, min_delay);
            state <= WAIT;
          end
        end
        WAIT: begin
          if (remaining == 0) begin
            done  <= 1'b1;
            busy  <= current.busy;
            rdata <= current.rdata;
            current.done_cycle = cycle + 1;
            requests.push_back(current);
            state <= DROP;
          end else begin
            remaining = remaining - 1;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

endmodule
