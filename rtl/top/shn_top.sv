// Home node top
module shn_top
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int NumSlices = 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // fabric, agent to home, one port per slice
    input  logic      [NumSlices-1:0]  req_valid_i,
    input  req_flit_t [NumSlices-1:0]  req_flit_i,
    output logic      [NumSlices-1:0]  req_credit_o,
    input  logic      [NumSlices-1:0][RspInLanes-1:0] rsp_valid_i,
    input  rsp_flit_t [NumSlices-1:0][RspInLanes-1:0] rsp_flit_i,
    output logic      [NumSlices-1:0][RspInLanes-1:0] rsp_credit_o,
    input  logic      [NumSlices-1:0]  dat_valid_i,
    input  dat_flit_t [NumSlices-1:0]  dat_flit_i,
    output logic      [NumSlices-1:0]  dat_credit_o,
    // fabric, home to agent
    output logic      [NumSlices-1:0]  snp_valid_o,
    output snp_flit_t [NumSlices-1:0]  snp_flit_o,
    input  logic      [NumSlices-1:0]  snp_credit_i,
    output logic      [NumSlices-1:0]  rsp_valid_o,
    output rsp_flit_t [NumSlices-1:0]  rsp_flit_o,
    input  logic      [NumSlices-1:0]  rsp_credit_i,
    output logic      [NumSlices-1:0]  dat_valid_o,
    output dat_flit_t [NumSlices-1:0]  dat_flit_o,
    input  logic      [NumSlices-1:0]  dat_credit_i,
    // AXI4 master, one per slice
    output logic      [NumSlices-1:0]  aw_valid_o,
    output axi_ax_t   [NumSlices-1:0]  aw_o,
    input  logic      [NumSlices-1:0]  aw_ready_i,
    output logic      [NumSlices-1:0]  w_valid_o,
    output axi_w_t    [NumSlices-1:0]  w_o,
    input  logic      [NumSlices-1:0]  w_ready_i,
    input  logic      [NumSlices-1:0]  b_valid_i,
    input  axi_b_t    [NumSlices-1:0]  b_i,
    output logic      [NumSlices-1:0]  b_ready_o,
    output logic      [NumSlices-1:0]  ar_valid_o,
    output axi_ax_t   [NumSlices-1:0]  ar_o,
    input  logic      [NumSlices-1:0]  ar_ready_i,
    input  logic      [NumSlices-1:0]  r_valid_i,
    input  axi_r_t    [NumSlices-1:0]  r_i,
    output logic      [NumSlices-1:0]  r_ready_o,
    // APB, 4 KiB a slice
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic      [14:0]           paddr_i,
    input  logic      [31:0]           pwdata_i,
    output logic      [31:0]           prdata_o,
    output logic                       pready_o,
    output logic                       pslverr_o,
    output logic                       irq_o
);

  logic rst_n;
  logic [SliceW-1:0] apb_slice;
  logic apb_hit;
  logic [NumSlices-1:0] slice_psel;
  logic [31:0] slice_prdata[NumSlices];
  logic [NumSlices-1:0] slice_pready;
  logic [NumSlices-1:0] slice_pslverr;
  logic [NumSlices-1:0] slice_irq;

  shn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // decode the slice of an APB access
  assign apb_slice = paddr_i[14:12];
  assign apb_hit   = int'(apb_slice) < NumSlices;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign slice_psel[s] = psel_i && apb_hit && int'(apb_slice) == s;

    shn_slice #(
        .NumSlices(NumSlices),
        .SliceId  (s)
    ) u_slice (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .req_valid_i (req_valid_i[s]),
        .req_flit_i  (req_flit_i[s]),
        .req_credit_o(req_credit_o[s]),
        .rsp_valid_i (rsp_valid_i[s]),
        .rsp_flit_i  (rsp_flit_i[s]),
        .rsp_credit_o(rsp_credit_o[s]),
        .dat_valid_i (dat_valid_i[s]),
        .dat_flit_i  (dat_flit_i[s]),
        .dat_credit_o(dat_credit_o[s]),
        .snp_valid_o (snp_valid_o[s]),
        .snp_flit_o  (snp_flit_o[s]),
        .snp_credit_i(snp_credit_i[s]),
        .rsp_valid_o (rsp_valid_o[s]),
        .rsp_flit_o  (rsp_flit_o[s]),
        .rsp_credit_i(rsp_credit_i[s]),
        .dat_valid_o (dat_valid_o[s]),
        .dat_flit_o  (dat_flit_o[s]),
        .dat_credit_i(dat_credit_i[s]),
        .aw_valid_o  (aw_valid_o[s]),
        .aw_o        (aw_o[s]),
        .aw_ready_i  (aw_ready_i[s]),
        .w_valid_o   (w_valid_o[s]),
        .w_o         (w_o[s]),
        .w_ready_i   (w_ready_i[s]),
        .b_valid_i   (b_valid_i[s]),
        .b_i         (b_i[s]),
        .b_ready_o   (b_ready_o[s]),
        .ar_valid_o  (ar_valid_o[s]),
        .ar_o        (ar_o[s]),
        .ar_ready_i  (ar_ready_i[s]),
        .r_valid_i   (r_valid_i[s]),
        .r_i         (r_i[s]),
        .r_ready_o   (r_ready_o[s]),
        .psel_i      (slice_psel[s]),
        .penable_i   (penable_i),
        .pwrite_i    (pwrite_i),
        .paddr_i     (paddr_i[11:0]),
        .pwdata_i    (pwdata_i),
        .prdata_o    (slice_prdata[s]),
        .pready_o    (slice_pready[s]),
        .pslverr_o   (slice_pslverr[s]),
        .irq_o       (slice_irq[s])
    );
  end

  // return the selected slice, or an error for a slice that is not built
  always_comb begin
    prdata_o  = '0;
    pready_o  = 1'b1;
    pslverr_o = psel_i && penable_i && !apb_hit;
    for (int s = 0; s < NumSlices; s++) begin
      if (slice_psel[s]) begin
        prdata_o  = slice_prdata[s];
        pready_o  = slice_pready[s];
        pslverr_o = slice_pslverr[s];
      end
    end
  end

  assign irq_o = |slice_irq;

  `include "shn_assert.svh"
  `SHN_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_n)

endmodule
