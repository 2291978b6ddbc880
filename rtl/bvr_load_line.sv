// Load line. Each total strobe updates a first-order filter of the total
// current, and the filtered current times the load-line resistance becomes
// the AVP offset with four fraction bits. Dividing by 320 (0.625 mV over
// 0.125 A times 1/64 mOhm) is a multiply by 52429 / 2^21 after a shift of 7.
// The output code takes the rounded offset only once the offset has moved
// more than half a code plus the hysteresis away from it.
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
  localparam int unsigned FineFracW = 4;
  localparam int unsigned FineShift = 21 - FineFracW;
  localparam int unsigned FineRawW = ScaledW - FineShift;

  localparam int unsigned MarginW = FineRawW + 2;

  localparam logic [ScaleW-1:0] Scale = 16'd52429;
  localparam logic [AvpW-1:0] AvpMax = '1;

  localparam logic [FineRawW-1:0] FineMax = FineRawW'(((1 << AvpW) - 1) << FineFracW);
  localparam int unsigned HalfCode = 1 << (FineFracW - 1);

  typedef logic [FilterW-1:0] filter_t;
  typedef logic signed [FilterDiffW-1:0] filter_diff_t;
  typedef logic [CurrentW-1:0] current_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic [ScaledW-1:0] scaled_t;
  typedef logic [FineRawW-1:0] fine_raw_t;
  typedef logic signed [MarginW-1:0] margin_t;

  logic [Stages-1:0] stage_q;
  filter_diff_t diff_q, diff_d;
  shift_t shift_q, shift_d;
  filter_t filter_q, filter_d;
  product_t product_q, product_d;
  scaled_t scaled_q, scaled_d;
  avp_t avp_q, avp_d;

  current_t current;
  fine_raw_t fine_raw;
  fine_raw_t rounded;
  margin_t fine;
  margin_t held;
  margin_t threshold;
  margin_t above;
  margin_t below;
  margin_t headroom;
  logic saturated;
  logic move_up;
  logic move_down;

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

  // Hysteresis on the unrounded offset
  // The clamp at 511 codes is folded into the up test as its own compare on c, so the clamp
  // and the two band tests run side by side instead of in series.
  assign fine_raw = fine_raw_t'(scaled_q >> FineShift);
  assign fine = margin_t'({2'b00, fine_raw});
  assign held = margin_t'({avp_q, FineFracW'(0)});
  assign threshold = margin_t'(HalfCode + 1) + margin_t'(cfg_i.hysteresis);
  assign above = fine - held - threshold;
  assign below = held - fine - threshold;
  assign headroom = margin_t'({2'b00, FineMax}) - held - threshold;
  assign move_up = !above[MarginW-1] && !headroom[MarginW-1];
  assign move_down = !below[MarginW-1];
  assign saturated = fine_raw >= FineMax;
  assign rounded = fine_raw + fine_raw_t'(HalfCode);

  always_comb begin
    product_d = product_q;
    scaled_d = scaled_q;
    avp_d = avp_q;
    if (stage_q[1]) product_d = product_t'(current) * product_t'(cfg_i.resistance);
    if (stage_q[2]) scaled_d = scaled_t'(product_q[ProductW-1:ProductDropW]) * scaled_t'(Scale);
    if (stage_q[3] && (move_up || move_down)) begin
      avp_d = saturated ? avp_t'(AvpMax) : avp_t'(rounded >> FineFracW);
    end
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
  `BVR_ASSERT(a_held_in_band, $past(stage_q[3] && !move_up && !move_down && cfg_i.enable)
                              |-> $stable(avp_q))
  `BVR_ASSERT(a_off_is_zero, !$past(cfg_i.enable) |-> avp_offset_o == '0)
  `BVR_ASSERT_KNOWN(a_avp_known, avp_offset_o)

endmodule
