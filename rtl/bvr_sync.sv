// Two-flop synchronizer for asynchronous level inputs
module bvr_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions also read the reset, in disable iff
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  `include "bvr_assert.svh"

  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  `BVR_ASSERT_INIT(a_width_nonzero, Width > 0)
  `BVR_ASSERT_KNOWN(a_output_known, q_o)

endmodule
