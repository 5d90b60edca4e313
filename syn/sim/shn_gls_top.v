// Small-build top over a slice netlist
module shn_top (
    input          clk_i,
    input          rst_ni,
    input          req_valid_i,
    input  [ 80:0] req_flit_i,
    output         req_credit_o,
    input  [  1:0] rsp_valid_i,
    input  [ 71:0] rsp_flit_i,
    output [  1:0] rsp_credit_o,
    input          dat_valid_i,
    input  [608:0] dat_flit_i,
    output         dat_credit_o,
    output         snp_valid_o,
    output [ 75:0] snp_flit_o,
    input          snp_credit_i,
    output         rsp_valid_o,
    output [ 35:0] rsp_flit_o,
    input          rsp_credit_i,
    output         dat_valid_o,
    output [608:0] dat_flit_o,
    input          dat_credit_i,
    output         aw_valid_o,
    output [ 75:0] aw_o,
    input          aw_ready_i,
    output         w_valid_o,
    output [576:0] w_o,
    input          w_ready_i,
    input          b_valid_i,
    input  [  9:0] b_i,
    output         b_ready_o,
    output         ar_valid_o,
    output [ 75:0] ar_o,
    input          ar_ready_i,
    input          r_valid_i,
    input  [522:0] r_i,
    output         r_ready_o,
    input          psel_i,
    input          penable_i,
    input          pwrite_i,
    input  [ 14:0] paddr_i,
    input  [ 31:0] pwdata_i,
    output [ 31:0] prdata_o,
    output         pready_o,
    output         pslverr_o,
    output         irq_o
);

  reg  [ 1:0] rst_sync_q;
  wire        rst_n;
  wire        apb_hit;
  wire [31:0] slice_prdata;
  wire        slice_pready;
  wire        slice_pslverr;

  // Synchronize the reset release
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_sync_q <= 2'b00;
    else rst_sync_q <= {rst_sync_q[0], 1'b1};
  end

  assign rst_n   = rst_sync_q[1];

  // Decode the one slice
  assign apb_hit = paddr_i[14:12] == 3'd0;

  shn_slice u_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid_i),
      .req_flit_i  (req_flit_i),
      .req_credit_o(req_credit_o),
      .rsp_valid_i (rsp_valid_i),
      .rsp_flit_i  (rsp_flit_i),
      .rsp_credit_o(rsp_credit_o),
      .dat_valid_i (dat_valid_i),
      .dat_flit_i  (dat_flit_i),
      .dat_credit_o(dat_credit_o),
      .snp_valid_o (snp_valid_o),
      .snp_flit_o  (snp_flit_o),
      .snp_credit_i(snp_credit_i),
      .rsp_valid_o (rsp_valid_o),
      .rsp_flit_o  (rsp_flit_o),
      .rsp_credit_i(rsp_credit_i),
      .dat_valid_o (dat_valid_o),
      .dat_flit_o  (dat_flit_o),
      .dat_credit_i(dat_credit_i),
      .aw_valid_o  (aw_valid_o),
      .aw_o        (aw_o),
      .aw_ready_i  (aw_ready_i),
      .w_valid_o   (w_valid_o),
      .w_o         (w_o),
      .w_ready_i   (w_ready_i),
      .b_valid_i   (b_valid_i),
      .b_i         (b_i),
      .b_ready_o   (b_ready_o),
      .ar_valid_o  (ar_valid_o),
      .ar_o        (ar_o),
      .ar_ready_i  (ar_ready_i),
      .r_valid_i   (r_valid_i),
      .r_i         (r_i),
      .r_ready_o   (r_ready_o),
      .psel_i      (psel_i && apb_hit),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i[11:0]),
      .pwdata_i    (pwdata_i),
      .prdata_o    (slice_prdata),
      .pready_o    (slice_pready),
      .pslverr_o   (slice_pslverr),
      .irq_o       (irq_o)
  );

  // Answer an access to a missing slice with an error
  assign prdata_o  = psel_i && apb_hit ? slice_prdata : 32'd0;
  assign pready_o  = psel_i && apb_hit ? slice_pready : 1'b1;
  assign pslverr_o = psel_i && apb_hit ? slice_pslverr : psel_i && penable_i;

endmodule
