// Cover points of the error front end
module bvr_cov_front_end
  import bvr_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              err_valid_i,
    input logic              adc_lost_o,
    input front_end_status_t status_o
);

  typedef logic [7:0] spacing_t;

  // Clocks since the last strobe on the pins, saturated
  logic seen_q;
  spacing_t spacing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      spacing_q <= '0;
    end else if (err_valid_i) begin
      seen_q <= 1'b1;
      spacing_q <= spacing_t'(1);
    end else if (spacing_q != '1) begin
      spacing_q <= spacing_q + 1'b1;
    end
  end

  // Strobe spacing at the limit
  c_spacing_below_minimum : cover property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_i && seen_q && spacing_q == spacing_t'(SampleSpacing - 1));
  c_spacing_at_minimum : cover property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_i && seen_q && spacing_q == spacing_t'(SampleSpacing));
  c_spacing_count_saturated : cover property (@(posedge clk_i) disable iff (!rst_ni)
    status_o.spacing_errors == '1);

  // ADC lost
  c_adc_lost : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !$past(adc_lost_o) && adc_lost_o);
  c_adc_back : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(adc_lost_o) && !adc_lost_o);

endmodule

bind bvr_front_end bvr_cov_front_end u_cov_front_end (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .err_valid_i(err_valid_i),
    .adc_lost_o (adc_lost_o),
    .status_o   (status_o)
);
