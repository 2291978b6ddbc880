// Reset synchronizer, asynchronous assert and two-flop synchronous release
module bvr_rst_sync (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the pin also gates the output and feeds assertions
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  `include "bvr_assert.svh"

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  // Gate with the pin as well, so the output is low even before the first
  // clock edge when the pin is low from time zero and the flops never saw a
  // falling edge.
  assign rst_no = sync_q && rst_ni;

  // Checked with the raw reset so that the release itself is covered
  `BVR_ASSERT(a_assert_at_once, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `BVR_ASSERT(a_release_after_two, $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2), clk_i, 1'b1)

endmodule
