// Bus-side properties of the I2C target, bound into bvr_i2c_target
module bvr_i2c_target_props
  import bvr_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     scl_i,
    input logic     sda_i,
    input logic     scl_oe_o,
    input logic     sda_oe_o,
    input logic     req_valid_o,
    input logic     rsp_valid_i,
    // Internal state for the induction lemmas
    input logic     outstanding_q,
    input logic     scl_oe_q,
    input logic     releasing_q,
    input logic     drive_pending_q,
    input logic     drive_on_rsp_q,
    input logic     [8:0] timer_q,
    input logic     scl_level
);

  `include "bvr_assert.svh"

  // Clocks from the answer to the SCL release. SDA takes the answer 47 clocks
  // after the stretching fall at the latest, and SCL is released 480 clocks
  // after that, so the earliest answer (two clocks after the fall) sets the
  // upper bound.
  localparam int unsigned ReleaseMin = 481;
  localparam int unsigned ReleaseMax = 526;
  localparam int unsigned AgeW = 10;

  typedef logic [AgeW-1:0] age_t;

  logic request_open_q;
  logic answer_taken;
  age_t answer_age_q;
  logic scl_oe_prev_q;

  assign answer_taken = request_open_q && rsp_valid_i && !req_valid_o;

  // Request and answer tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_open_q <= 1'b0;
      answer_age_q  <= '0;
      scl_oe_prev_q <= 1'b0;
    end else begin
      if (req_valid_o) begin
        request_open_q <= 1'b1;
      end else if (answer_taken) begin
        request_open_q <= 1'b0;
      end

      if (answer_taken) begin
        answer_age_q <= age_t'(1);
      end else if (!scl_oe_o) begin
        answer_age_q <= '0;
      end else if (answer_age_q != '0 && answer_age_q != '1) begin
        answer_age_q <= answer_age_q + age_t'(1);
      end

      scl_oe_prev_q <= scl_oe_o;
    end
  end

`ifdef FORMAL
  // Reset in the first step only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  // Wired-AND bus, the line is low while the target pulls it
  always_comb begin
    assume (rst_ni == !init_q);
    if (scl_oe_o) assume (!scl_i);
    if (sda_oe_o) assume (!sda_i);
  end

  // Lemmas tying the tracking to the stretch state, so that induction closes
  localparam int unsigned DriveReady = 47;
  localparam int unsigned ReleaseClocks = 480;
  always @(posedge clk_i) begin
    if (!init_q) begin
      l_outstanding : assert (request_open_q == (outstanding_q && !req_valid_o));
      l_waiting : assert (!outstanding_q ||
                          (scl_oe_q && drive_pending_q && drive_on_rsp_q && !releasing_q &&
                           answer_age_q == '0 && timer_q >= 9'd1));
      l_answered : assert (!(scl_oe_q && !outstanding_q && !releasing_q) ||
                           (drive_pending_q && !drive_on_rsp_q && timer_q <= 9'(DriveReady) &&
                            answer_age_q != '0 && answer_age_q + 2 <= age_t'(timer_q)));
      l_releasing : assert (!releasing_q ||
                            (scl_oe_q && !outstanding_q && !drive_pending_q && timer_q >= 9'd1 &&
                             timer_q <= 9'(ReleaseClocks) && answer_age_q >= age_t'(timer_q) &&
                             answer_age_q <= age_t'(timer_q) + age_t'(45)));
      l_line_low : assert (!scl_oe_q || !scl_level);
      l_free : assert (scl_oe_q || (!outstanding_q && !releasing_q &&
                                     (answer_age_q == '0 || scl_oe_prev_q)));
    end
  end

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_one_outstanding : assert (!(req_valid_o && request_open_q));
      p_request_stretched : assert (!req_valid_o || scl_oe_o);
      p_stretch_while_outstanding : assert (!request_open_q || scl_oe_o);
      p_stretch_has_request : assert (!(scl_oe_o && !scl_oe_prev_q) || req_valid_o);
      p_release_after_answer : assert (!(!scl_oe_o && scl_oe_prev_q) ||
                                       (answer_age_q >= age_t'(ReleaseMin) &&
                                        answer_age_q <= age_t'(ReleaseMax)));
      p_release_bound : assert (!scl_oe_o || answer_age_q < age_t'(ReleaseMax));
    end
  end
`else
  `BVR_ASSERT(p_one_outstanding, req_valid_o |-> !request_open_q)
  `BVR_ASSERT(p_request_stretched, req_valid_o |-> scl_oe_o)
  `BVR_ASSERT(p_stretch_while_outstanding, request_open_q |-> scl_oe_o)
  `BVR_ASSERT(p_stretch_has_request, $rose(scl_oe_o) |-> req_valid_o)
  `BVR_ASSERT(p_release_after_answer, $fell(scl_oe_o) |->
              answer_age_q >= age_t'(ReleaseMin) && answer_age_q <= age_t'(ReleaseMax))
  `BVR_ASSERT(p_release_bound, scl_oe_o |-> answer_age_q < age_t'(ReleaseMax))
`endif

endmodule

bind bvr_i2c_target bvr_i2c_target_props u_formal_props (.*);
