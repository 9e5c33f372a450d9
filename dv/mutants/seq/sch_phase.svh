  // Slot phase as the scheduler drives it: low in reset and in the first
  // cycle after it, then toggling
  reg phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  always @(*) begin
    assume (phase == phase_q);
  end
