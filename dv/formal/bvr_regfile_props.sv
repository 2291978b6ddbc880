// Request and answer properties of the register file, bound into bvr_regfile
module bvr_regfile_props
  import bvr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    input logic rsp_valid_o,
    input logic coef_wr_valid_o,
    input logic coef_wr_done_i,
    input logic coef_wr_refused_i,
    // Internal state for the induction lemmas
    input logic req_valid_q,
    input logic clear_q,
    input logic clear_check_q
);

  `include "bvr_assert.svh"

  localparam int unsigned AnswerClocks = 4;

  typedef logic [2:0] age_t;

  logic open_q;
  age_t age_q;

  // Open request and its age in clocks, 1 in the clock after the strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      age_q  <= '0;
    end else if (req_valid_i) begin
      open_q <= 1'b1;
      age_q  <= age_t'(1);
    end else if (rsp_valid_o) begin
      open_q <= 1'b0;
      age_q  <= '0;
    end else if (open_q && age_q != '1) begin
      age_q <= age_q + age_t'(1);
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;
  logic coef_wr_valid_q;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    coef_wr_valid_q <= coef_wr_valid_o;
  end

  // The target sends one request at a time, and the coefficient bank gives
  // its verdict in the clock after the write
  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (!(req_valid_i && open_q));
      assume ((coef_wr_done_i || coef_wr_refused_i) == coef_wr_valid_q);
      assume (!(coef_wr_done_i && coef_wr_refused_i));
    end
  end

  // Lemma for induction, work in flight belongs to the open request
  always @(posedge clk_i) begin
    if (!init_q) begin
      l_work_open : assert (3'(req_valid_q) + 3'(clear_q) + 3'(clear_check_q) + 3'(coef_wr_valid_o) +
                            3'(coef_wr_valid_q) + 3'(rsp_valid_o) <= 3'd1 &&
                            (!(req_valid_q || clear_q || clear_check_q || coef_wr_valid_o ||
                               coef_wr_valid_q) || open_q));
    end
  end

  always @(posedge clk_i) begin
    if (!init_q) begin
      p_answer_needs_request : assert (!rsp_valid_o || open_q);
      p_answer_bound : assert (!open_q || age_q <= age_t'(AnswerClocks));
    end
  end
`else
  `BVR_ASSERT(p_answer_needs_request, rsp_valid_o |-> open_q)
  `BVR_ASSERT(p_answer_bound, open_q |-> age_q <= age_t'(AnswerClocks))
`endif

endmodule

bind bvr_regfile bvr_regfile_props u_formal_props (.*);
