// FIFO refinement harness
module shn_comp_fifo
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      job_push_i,
    input snp_job_t  job_data_i,
    input logic      job_pop_i,
    input logic      rsp_push_i,
    input rsp_flit_t rsp_data_i,
    input logic      rsp_pop_i,
    input logic      dat_push_i,
    input dat_flit_t dat_data_i,
    input logic      dat_pop_i
);

  // Check every FIFO form that the snoop unit and the response receiver
  // build, with the parameters of their own instances
  logic job_bad;
  logic job_inv_bad;
  logic rsp_bad;
  logic rsp_inv_bad;
  logic dat_bad;
  logic dat_inv_bad;

  shn_comp_fifo_check #(
      .T    (snp_job_t),
      .Depth(SnpJobDepth)
  ) u_job (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .push_i   (job_push_i),
      .data_i   (job_data_i),
      .pop_i    (job_pop_i),
      .bad_o    (job_bad),
      .inv_bad_o(job_inv_bad)
  );

  shn_comp_fifo_check #(
      .T          (rsp_flit_t),
      .Depth      (RspInDepth),
      .MaxFlopBits(0)
  ) u_rsp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .push_i   (rsp_push_i),
      .data_i   (rsp_data_i),
      .pop_i    (rsp_pop_i),
      .bad_o    (rsp_bad),
      .inv_bad_o(rsp_inv_bad)
  );

  shn_comp_fifo_check #(
      .T    (dat_flit_t),
      .Depth(DatInDepth)
  ) u_dat (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .push_i   (dat_push_i),
      .data_i   (dat_data_i),
      .pop_i    (dat_pop_i),
      .bad_o    (dat_bad),
      .inv_bad_o(dat_inv_bad)
  );

`ifdef FORMAL
  // Start in reset for one cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  always_comb begin
    if (!init_q) begin
      p_fifo : assert (!job_bad && !rsp_bad && !dat_bad);
      p_fifo_inv : assert (!job_inv_bad && !rsp_inv_bad && !dat_inv_bad);
    end
  end
`endif

`ifndef SYNTHESIS
  a_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_bad && !rsp_bad && !dat_bad)
  else $error("%m: a FIFO differs from its reference queue");

  a_fifo_inv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !job_inv_bad && !rsp_inv_bad && !dat_inv_bad)
  else $error("%m: a FIFO's storage differs from its reference queue");
`endif

endmodule
