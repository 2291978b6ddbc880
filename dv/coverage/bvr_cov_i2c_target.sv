// Cover points of the I2C target
module bvr_cov_i2c_target
  import bvr_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     scl_i,
    input logic     sda_i,
    input logic     scl_oe_o,
    input logic     req_valid_o,
    input reg_req_t req_o,
    input logic     rsp_valid_i,
    input reg_rsp_t rsp_i
);

  // Bus conditions, taken from the pins without the filter
  logic scl_q;
  logic sda_q;
  logic transfer_q;
  logic start;
  logic stop;

  assign start = scl_q && scl_i && sda_q && !sda_i;
  assign stop = scl_q && scl_i && !sda_q && sda_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scl_q <= 1'b1;
      sda_q <= 1'b1;
      transfer_q <= 1'b0;
    end else begin
      scl_q <= scl_i;
      sda_q <= sda_i;
      if (start) transfer_q <= 1'b1;
      else if (stop) transfer_q <= 1'b0;
    end
  end

  // Register access in flight
  logic outstanding_q;
  logic write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      write_q <= 1'b0;
    end else if (req_valid_o) begin
      outstanding_q <= 1'b1;
      write_q <= req_o.write;
    end else if (rsp_valid_i) begin
      outstanding_q <= 1'b0;
    end
  end

  c_start : cover property (@(posedge clk_i) disable iff (!rst_ni) start && !transfer_q);
  c_repeated_start : cover property (@(posedge clk_i) disable iff (!rst_ni) start && transfer_q);
  c_stop : cover property (@(posedge clk_i) disable iff (!rst_ni) stop && transfer_q);
  c_stretch_on_write : cover property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q && write_q && scl_oe_o);
  c_stretch_on_read : cover property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q && !write_q && scl_oe_o);
  c_write_refused : cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i && outstanding_q && write_q && rsp_i.error);
  c_read_refused : cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i && outstanding_q && !write_q && rsp_i.error);

endmodule

bind bvr_i2c_target bvr_cov_i2c_target u_cov_i2c_target (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .scl_i      (scl_i),
    .sda_i      (sda_i),
    .scl_oe_o   (scl_oe_o),
    .req_valid_o(req_valid_o),
    .req_o      (req_o),
    .rsp_valid_i(rsp_valid_i),
    .rsp_i      (rsp_i)
);
