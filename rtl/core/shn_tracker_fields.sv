// Tracker request and snoop job fields
module shn_tracker_fields
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    // writes
    input  logic      alloc_valid_i,
    input  trk_t      alloc_trk_i,
    input  req_flit_t alloc_req_i,
    input  logic      dec_valid_i,
    input  trk_t      dec_trk_i,
    input  snp_job_t  dec_job_i,
    input  snp_op_e   dec_snp2_op_i,
    // replay port
    input  logic      replay_re_i,
    input  trk_t      replay_trk_i,
    output req_flit_t replay_req_o,
    // snoop job port
    input  logic      job_re_i,
    input  trk_t      job_trk_i,
    output snp_job_t  job_o,
    output snp_op_e   job_snp2_op_o,
    // memory read and write ports
    input  logic      rd_re_i,
    input  trk_t      rd_trk_i,
    output line_t     rd_addr_o,
    input  logic      wr_re_i,
    input  trk_t      wr_trk_i,
    output line_t     wr_addr_o,
    // response, data and header ports
    input  logic      rsp_re_i,
    input  trk_t      rsp_trk_i,
    output node_t     rsp_src_o,
    output txn_t      rsp_txn_o,
    output qos_t      rsp_qos_o,
    input  logic      dat_re_i,
    input  trk_t      dat_trk_i,
    output node_t     dat_src_o,
    output txn_t      dat_txn_o,
    input  logic      hdr_re_i,
    input  trk_t      hdr_trk_i,
    output node_t     hdr_src_o,
    output txn_t      hdr_txn_o
);

  `include "shn_assert.svh"

  localparam int ReqW = $bits(req_flit_t);
  localparam int JobW = $bits(snp_job_t) + $bits(snp_op_e);
  localparam int IdW = $bits(node_t) + $bits(txn_t) + $bits(qos_t);
  localparam int NameW = $bits(node_t) + $bits(txn_t);

  // Each reader has its own copy, so that every message port can read in
  // the same cycle without a shared read arbiter.
  logic [  IdW-1:0] id_wdata;
  logic [  IdW-1:0] rsp_id;
  logic [NameW-1:0] name_wdata;
  logic [NameW-1:0] dat_id;
  logic [NameW-1:0] hdr_id;
  logic [ JobW-1:0] job_word;

  assign id_wdata   = {alloc_req_i.src, alloc_req_i.txn, alloc_req_i.qos};
  assign name_wdata = {alloc_req_i.src, alloc_req_i.txn};

  // whole request for replay
  shn_ram_1r1w #(
      .Width(ReqW),
      .Depth(NumTrk)
  ) u_req_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_trk_i),
      .wdata_i(alloc_req_i),
      .wmask_i('1),
      .re_i   (replay_re_i),
      .raddr_i(replay_trk_i),
      .rdata_o(replay_req_o)
  );

  // snoop job kept from the decision
  shn_ram_1r1w #(
      .Width(JobW),
      .Depth(NumTrk)
  ) u_job_ram (
      .clk_i  (clk_i),
      .we_i   (dec_valid_i),
      .waddr_i(dec_trk_i),
      .wdata_i({dec_job_i, dec_snp2_op_i}),
      .wmask_i('1),
      .re_i   (job_re_i),
      .raddr_i(job_trk_i),
      .rdata_o(job_word)
  );

  assign job_o = snp_job_t'(job_word[JobW-1:$bits(snp_op_e)]);
  assign job_snp2_op_o = snp_op_e'(job_word[$bits(snp_op_e)-1:0]);

  // line address for memory requests
  shn_ram_1r1w #(
      .Width(LineW),
      .Depth(NumTrk)
  ) u_rd_addr_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_trk_i),
      .wdata_i(alloc_req_i.addr),
      .wmask_i('1),
      .re_i   (rd_re_i),
      .raddr_i(rd_trk_i),
      .rdata_o(rd_addr_o)
  );

  shn_ram_1r1w #(
      .Width(LineW),
      .Depth(NumTrk)
  ) u_wr_addr_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_trk_i),
      .wdata_i(alloc_req_i.addr),
      .wmask_i('1),
      .re_i   (wr_re_i),
      .raddr_i(wr_trk_i),
      .rdata_o(wr_addr_o)
  );

  // requester identity for outbound messages
  shn_ram_1r1w #(
      .Width(IdW),
      .Depth(NumTrk)
  ) u_rsp_id_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_trk_i),
      .wdata_i(id_wdata),
      .wmask_i('1),
      .re_i   (rsp_re_i),
      .raddr_i(rsp_trk_i),
      .rdata_o(rsp_id)
  );

  shn_ram_1r1w #(
      .Width(NameW),
      .Depth(NumTrk)
  ) u_dat_id_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_trk_i),
      .wdata_i(name_wdata),
      .wmask_i('1),
      .re_i   (dat_re_i),
      .raddr_i(dat_trk_i),
      .rdata_o(dat_id)
  );

  // Write the header copy a cycle after the allocation, because the
  // allocation decision reaches this register file too late. A header is
  // read only once memory or forwarded data is in, many cycles later.
  logic hdr_we_q;
  trk_t hdr_waddr_q;
  logic [NameW-1:0] hdr_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hdr_we_q <= 1'b0;
    else hdr_we_q <= alloc_valid_i;
  end

  always_ff @(posedge clk_i) begin
    hdr_waddr_q <= alloc_trk_i;
    hdr_wdata_q <= name_wdata;
  end

  shn_ram_1r1w #(
      .Width(NameW),
      .Depth(NumTrk)
  ) u_hdr_id_ram (
      .clk_i  (clk_i),
      .we_i   (hdr_we_q),
      .waddr_i(hdr_waddr_q),
      .wdata_i(hdr_wdata_q),
      .wmask_i('1),
      .re_i   (hdr_re_i),
      .raddr_i(hdr_trk_i),
      .rdata_o(hdr_id)
  );

  assign {rsp_src_o, rsp_txn_o, rsp_qos_o} = rsp_id;
  assign {dat_src_o, dat_txn_o} = dat_id;
  assign {hdr_src_o, hdr_txn_o} = hdr_id;

  // A read of the entry written in the same cycle would return stale data.
  `SHN_ASSERT(replay_after_write_a, !(replay_re_i && alloc_valid_i && replay_trk_i == alloc_trk_i),
              clk_i, 1'b1)
  `SHN_ASSERT(job_after_write_a, !(job_re_i && dec_valid_i && job_trk_i == dec_trk_i), clk_i, 1'b1)
  `SHN_ASSERT(hdr_after_alloc_a, !(hdr_re_i && alloc_valid_i && hdr_trk_i == alloc_trk_i))
  `SHN_ASSERT(hdr_after_write_a, !(hdr_re_i && hdr_we_q && hdr_trk_i == hdr_waddr_q))

endmodule
