// Range of the compensator hand-back offset, bound into bvr_comp_handback
module bvr_comp_handback_props
  import bvr_pkg::*;
  import bvr_comp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input acc_t offset_q
);

  `include "bvr_assert.svh"

  logic offset_in_range;
  assign offset_in_range = offset_q >= IntegralMin && offset_q <= IntegralMax;

`ifdef FORMAL
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_offset_in_range : assert (offset_in_range);
    end
  end
`else
  `BVR_ASSERT(p_offset_in_range, offset_in_range)
`endif

endmodule

bind bvr_comp_handback bvr_comp_handback_props u_formal_props (.*);
