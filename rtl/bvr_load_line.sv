// Load line. Each total strobe updates a first-order filter of the total
// current, and the filtered current times the load-line resistance becomes
// the AVP offset code. Dividing by 320 (0.625 mV over 0.125 A times
// 1/64 mOhm) is a multiply by 52429 / 2^21 after a shift of 7, rounded to
// nearest.
module bvr_load_line
  import bvr_pkg::*;
(
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertion macros
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  load_line_cfg_t    cfg_i,
    input  logic              total_valid_i,
    input  isense_sum_t       total_i,
    output avp_t              avp_offset_o,
    output load_line_status_t status_o
);

  `include "bvr_assert.svh"

  localparam int unsigned Stages = 4;

  // Filter state, current codes with 15 fraction bits
  localparam int unsigned FilterFracW = 15;
  localparam int unsigned FilterW = IsenseSumW + FilterFracW;
  localparam int unsigned FilterDiffW = FilterW + 1;

  // Filtered current keeps 4 fraction bits into the multiply
  localparam int unsigned CurrentFracW = 4;
  localparam int unsigned CurrentW = IsenseSumW + CurrentFracW;
  localparam int unsigned ProductW = CurrentW + ResistanceW;
  localparam int unsigned ProductDropW = 7;
  localparam int unsigned ScaledInW = ProductW - ProductDropW;
  localparam int unsigned ScaleW = 16;
  localparam int unsigned ScaledW = ScaledInW + ScaleW;
  localparam int unsigned ScaleShift = 21;
  localparam int unsigned CodeW = ScaledW - ScaleShift;

  localparam logic [ScaleW-1:0] Scale = 16'd52429;
  localparam logic [CodeW-1:0] AvpMax = CodeW'((1 << AvpW) - 1);

  typedef logic [FilterW-1:0] filter_t;
  typedef logic signed [FilterDiffW-1:0] filter_diff_t;
  typedef logic [CurrentW-1:0] current_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic [ScaledW-1:0] scaled_t;
  typedef logic [CodeW-1:0] code_t;
  typedef logic [CodeW:0] half_code_t;

  logic [Stages-1:0] stage_q;
  filter_diff_t diff_q, diff_d;
  shift_t shift_q, shift_d;
  filter_t filter_q, filter_d;
  product_t product_q, product_d;
  scaled_t scaled_q, scaled_d;
  avp_t avp_q, avp_d;

  current_t current;
  half_code_t half_code;
  code_t code;

  // Filter
  always_comb begin
    diff_d   = diff_q;
    shift_d  = shift_q;
    filter_d = filter_q;
    if (total_valid_i) begin
      diff_d  = filter_diff_t'({total_i, {FilterFracW{1'b0}}}) - filter_diff_t'({1'b0, filter_q});
      shift_d = cfg_i.filter_shift;
    end
    if (stage_q[0]) filter_d = filter_t'(filter_diff_t'({1'b0, filter_q}) + (diff_q >>> shift_q));
  end

  // Resistance and scale
  assign current = current_t'(filter_q >> (FilterFracW - CurrentFracW));
  // Round to nearest, a floor here alone would cost up to one reference LSB
  assign half_code = scaled_q[ScaledW-1:ScaleShift-1] + half_code_t'(1);
  assign code = code_t'(half_code >> 1);

  always_comb begin
    product_d = product_q;
    scaled_d = scaled_q;
    avp_d = avp_q;
    if (stage_q[1]) product_d = product_t'(current) * product_t'(cfg_i.resistance);
    if (stage_q[2]) scaled_d = scaled_t'(product_q[ProductW-1:ProductDropW]) * scaled_t'(Scale);
    if (stage_q[3]) avp_d = (code > AvpMax) ? avp_t'(AvpMax) : avp_t'(code);
    if (!cfg_i.enable) avp_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      diff_q <= '0;
      shift_q <= '0;
      filter_q <= '0;
      product_q <= '0;
      scaled_q <= '0;
      avp_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], total_valid_i};
      diff_q <= diff_d;
      shift_q <= shift_d;
      filter_q <= filter_d;
      product_q <= product_d;
      scaled_q <= scaled_d;
      avp_q <= avp_d;
    end
  end

  assign avp_offset_o = avp_q;
  assign status_o = '{avp_offset: avp_q};

  `BVR_ASSERT(a_strobes_apart, total_valid_i |-> stage_q == '0)
  `BVR_ASSERT(a_filter_in_range, filter_q <= filter_t'({{IsenseSumW{1'b1}}, {FilterFracW{1'b0}}}))
  `BVR_ASSERT(a_off_is_zero, !$past(cfg_i.enable) |-> avp_offset_o == '0)
  `BVR_ASSERT_KNOWN(a_avp_known, avp_offset_o)

endmodule
