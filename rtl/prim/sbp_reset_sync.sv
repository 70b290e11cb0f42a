// Reset synchronizer wrapper

`include "sbp_assert.svh"

module sbp_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic ready_o
);

  logic [Stages-1:0] sync_q;
  logic              ready_q;

  // Assert asynchronously, release after the synchronizer stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  // Copy the last stage for logic that needs reset as data, so the reset net
  // itself only reaches asynchronous pins. The copy holds itself set, so its input
  // differs from the last stage's and synthesis cannot merge the two flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_q | sync_q[Stages-2];
    end
  end

  assign rst_no  = sync_q[Stages-1];
  assign ready_o = ready_q;

endmodule
