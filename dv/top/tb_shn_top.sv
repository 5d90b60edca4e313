// Top-level testbench
module tb_shn_top;
  import shn_pkg::*;
  import shn_cfg_pkg::*;
  import shn_tb_pkg::*;

  localparam int Slices = TbSlices;
  localparam int RowW = BankSetW;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // fabric, agent to home
  logic [Slices-1:0] req_valid = '0;
  req_flit_t [Slices-1:0] req_flit = '0;
  logic [Slices-1:0] req_credit;
  logic [Slices-1:0][RspInLanes-1:0] rsp_valid = '0;
  rsp_flit_t [Slices-1:0][RspInLanes-1:0] rsp_flit = '0;
  logic [Slices-1:0][RspInLanes-1:0] rsp_credit;
  logic [Slices-1:0] dat_valid = '0;
  dat_flit_t [Slices-1:0] dat_flit = '0;
  logic [Slices-1:0] dat_credit;

  // fabric, home to agent
  logic [Slices-1:0] snp_valid;
  snp_flit_t [Slices-1:0] snp_flit;
  logic [Slices-1:0] snp_credit = '0;
  logic [Slices-1:0] rspo_valid;
  rsp_flit_t [Slices-1:0] rspo_flit;
  logic [Slices-1:0] rspo_credit = '0;
  logic [Slices-1:0] dato_valid;
  dat_flit_t [Slices-1:0] dato_flit;
  logic [Slices-1:0] dato_credit = '0;

  // memory side
  logic [Slices-1:0] aw_valid;
  axi_ax_t [Slices-1:0] aw;
  logic [Slices-1:0] aw_ready = '0;
  logic [Slices-1:0] w_valid;
  axi_w_t [Slices-1:0] w;
  logic [Slices-1:0] w_ready = '0;
  logic [Slices-1:0] b_valid = '0;
  axi_b_t [Slices-1:0] b = '0;
  logic [Slices-1:0] b_ready;
  logic [Slices-1:0] ar_valid;
  axi_ax_t [Slices-1:0] ar;
  logic [Slices-1:0] ar_ready = '0;
  logic [Slices-1:0] r_valid = '0;
  axi_r_t [Slices-1:0] r = '0;
  logic [Slices-1:0] r_ready;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [14:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  shn_top #(
      .NumSlices(Slices)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_flit_i  (req_flit),
      .req_credit_o(req_credit),
      .rsp_valid_i (rsp_valid),
      .rsp_flit_i  (rsp_flit),
      .rsp_credit_o(rsp_credit),
      .dat_valid_i (dat_valid),
      .dat_flit_i  (dat_flit),
      .dat_credit_o(dat_credit),
      .snp_valid_o (snp_valid),
      .snp_flit_o  (snp_flit),
      .snp_credit_i(snp_credit),
      .rsp_valid_o (rspo_valid),
      .rsp_flit_o  (rspo_flit),
      .rsp_credit_i(rspo_credit),
      .dat_valid_o (dato_valid),
      .dat_flit_o  (dato_flit),
      .dat_credit_i(dato_credit),
      .aw_valid_o  (aw_valid),
      .aw_o        (aw),
      .aw_ready_i  (aw_ready),
      .w_valid_o   (w_valid),
      .w_o         (w),
      .w_ready_i   (w_ready),
      .b_valid_i   (b_valid),
      .b_i         (b),
      .b_ready_o   (b_ready),
      .ar_valid_o  (ar_valid),
      .ar_o        (ar),
      .ar_ready_i  (ar_ready),
      .r_valid_i   (r_valid),
      .r_i         (r),
      .r_ready_o   (r_ready),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq)
  );

  tb_env env;
  string test_name;
  int seed = 1;
  longint timeout = 200000;
  bit measure_r = 1'b0;
  longint r_busy = 0;
  longint r_cycles = 0;
  bit check_swmr_on = 1'b1;
  int up_edges = 0;

  // flits offered while the home is in reset, and one credit in the cycle after the release edge
  bit reset_offer = 1'b0;
  req_flit_t [Slices-1:0] offer_req = '0;
  rsp_flit_t [Slices-1:0][RspInLanes-1:0] offer_rsp = '0;
  dat_flit_t [Slices-1:0] offer_dat = '0;
  bit credit_first = 1'b0;

  // start the clock after the reset has fallen
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > timeout) begin
      fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, timeout));
      end_test();
    end
  end

  // sample before the edge, drive after it
  always @(posedge clk) begin
    snp_flit_t snp_s [Slices];
    rsp_flit_t rspo_s[Slices];
    dat_flit_t dato_s[Slices];
    cycle++;

    // the home leaves reset at the second edge with rst_ni high
    up_edges <= rst_n ? (up_edges < 2 ? up_edges + 1 : 2) : 0;
    if (env != null && rst_n && up_edges == 2) begin
      for (int s = 0; s < Slices; s++) begin
        snp_s[s]  = snp_flit[s];
        rspo_s[s] = rspo_flit[s];
        dato_s[s] = dato_flit[s];
      end
      // note the cycles in which a slice holds its DAT credits
      if (u_dut.g_slice[0].u_slice.buf_wr_wait) env.dat_hold_last[0] = cycle;
      if (u_dut.g_slice[1].u_slice.buf_wr_wait) env.dat_hold_last[1] = cycle;
      env.step({Slices{1'b1}}, req_credit, rsp_credit, dat_credit, snp_valid, snp_s, rspo_valid,
               rspo_s, dato_valid, dato_s);
      for (int s = 0; s < Slices; s++) begin
        if (measure_r && s == 0) begin
          r_cycles++;
          if (r_valid[s] && r_ready[s]) r_busy++;
        end
        env.mem[s].step(ar_valid[s], ar[s], aw_valid[s], aw[s], w_valid[s], w[s], r_ready[s],
                        b_ready[s]);
        req_valid[s] <= env.req_valid[s];
        req_flit[s]  <= env.req_flit[s];
        rsp_valid[s] <= env.rsp_valid[s];
        for (int l = 0; l < RspInLanes; l++) rsp_flit[s][l] <= env.rsp_flit[s][l];
        dat_valid[s] <= env.dat_valid[s];
        dat_flit[s] <= env.dat_flit[s];
        snp_credit[s] <= env.snp_credit[s];
        rspo_credit[s] <= env.rspo_credit[s];
        dato_credit[s] <= env.dato_credit[s];
        ar_ready[s] <= env.mem[s].ar_ready;
        aw_ready[s] <= env.mem[s].aw_ready;
        w_ready[s] <= env.mem[s].w_ready;
        r_valid[s] <= env.mem[s].r_valid;
        r[s] <= env.mem[s].r;
        b_valid[s] <= env.mem[s].b_valid;
        b[s] <= env.mem[s].b;
      end
      if (check_swmr_on) env.check_swmr();
    end else if (reset_offer && !(rst_n && up_edges == 1)) begin
      // Offer a flit on every inbound link until the edge before the release edge. The home must
      // take none of them, because the logic behind each port is still in reset.
      req_valid <= '1;
      req_flit <= offer_req;
      rsp_valid <= '1;
      rsp_flit <= offer_rsp;
      dat_valid <= '1;
      dat_flit <= offer_dat;
      snp_credit <= '0;
      rspo_credit <= '0;
      dato_credit <= '0;
      ar_ready <= '0;
      aw_ready <= '0;
      w_ready <= '0;
      r_valid <= '0;
      b_valid <= '0;
    end else begin
      req_valid <= '0;
      rsp_valid <= '0;
      dat_valid <= '0;
      snp_credit <= '0;
      rspo_credit <= '0;
      dato_credit <= '0;
      ar_ready <= '0;
      aw_ready <= '0;
      w_ready <= '0;
      r_valid <= '0;
      b_valid <= '0;

      // return one credit on each outbound link in the cycle after the release edge
      if (credit_first && env != null && rst_n && up_edges == 1) begin
        snp_credit  <= '1;
        rspo_credit <= '1;
        dato_credit <= '1;
        for (int s = 0; s < Slices; s++) for (int c = 0; c < 3; c++) env.granted[s][c]++;
      end
    end
  end

  // ------------------------------------------------------------------
  // Filter backdoor
  // ------------------------------------------------------------------

`ifdef SHN_TB_NO_SF_BACKDOOR
  function automatic sf_set_t sf_read(int s, int set);
    fail("filter backdoor is not available in this build");
    return '0;
  endfunction

  task automatic sf_write(int s, int set, sf_set_t word);
    fail("filter backdoor is not available in this build");
  endtask
`else
  function automatic sf_set_t sf_read(int s, int set);
    logic [RowW-1:0] row;
    row = RowW'(set >> BankW);
    case ({
      s[0], set[1:0]
    })
      3'd0: return sf_set_t'(u_dut.g_slice[0].u_slice.u_sf_pipe.g_bank[0].u_ram.mem[row]);
      3'd1: return sf_set_t'(u_dut.g_slice[0].u_slice.u_sf_pipe.g_bank[1].u_ram.mem[row]);
      3'd2: return sf_set_t'(u_dut.g_slice[0].u_slice.u_sf_pipe.g_bank[2].u_ram.mem[row]);
      3'd3: return sf_set_t'(u_dut.g_slice[0].u_slice.u_sf_pipe.g_bank[3].u_ram.mem[row]);
      3'd4: return sf_set_t'(u_dut.g_slice[1].u_slice.u_sf_pipe.g_bank[0].u_ram.mem[row]);
      3'd5: return sf_set_t'(u_dut.g_slice[1].u_slice.u_sf_pipe.g_bank[1].u_ram.mem[row]);
      3'd6: return sf_set_t'(u_dut.g_slice[1].u_slice.u_sf_pipe.g_bank[2].u_ram.mem[row]);
      default: return sf_set_t'(u_dut.g_slice[1].u_slice.u_sf_pipe.g_bank[3].u_ram.mem[row]);
    endcase
  endfunction

  task automatic sf_write(int s, int set, sf_set_t word);
    logic [RowW-1:0] row;
    row = RowW'(set >> BankW);
    case ({
      s[0], set[1:0]
    })
      3'd0: u_dut.g_slice[0].u_slice.u_sf_pipe.g_bank[0].u_ram.mem[row] = word;
      3'd1: u_dut.g_slice[0].u_slice.u_sf_pipe.g_bank[1].u_ram.mem[row] = word;
      3'd2: u_dut.g_slice[0].u_slice.u_sf_pipe.g_bank[2].u_ram.mem[row] = word;
      3'd3: u_dut.g_slice[0].u_slice.u_sf_pipe.g_bank[3].u_ram.mem[row] = word;
      3'd4: u_dut.g_slice[1].u_slice.u_sf_pipe.g_bank[0].u_ram.mem[row] = word;
      3'd5: u_dut.g_slice[1].u_slice.u_sf_pipe.g_bank[1].u_ram.mem[row] = word;
      3'd6: u_dut.g_slice[1].u_slice.u_sf_pipe.g_bank[2].u_ram.mem[row] = word;
      default: u_dut.g_slice[1].u_slice.u_sf_pipe.g_bank[3].u_ram.mem[row] = word;
    endcase
  endtask
`endif

  // eviction buffer entry of a slice, through the backdoor
  function automatic bit evb_read(int s, int e, output sf_victim_t victim);
    if (s == 0) begin
      victim = u_dut.g_slice[0].u_slice.u_sf_evict.entry_q[e];
      return u_dut.g_slice[0].u_slice.u_sf_evict.valid_q[e];
    end
    victim = u_dut.g_slice[1].u_slice.u_sf_evict.entry_q[e];
    return u_dut.g_slice[1].u_slice.u_sf_evict.valid_q[e];
  endfunction

  `include "tb_shn_secded.svh"
  `include "tb_shn_checks.svh"
  `include "tb_shn_tests.svh"
  `include "tb_shn_tests_io.svh"
  `include "tb_shn_case.svh"
  `include "tb_shn_tests_evict.svh"
  `include "tb_shn_tests_maint.svh"
  `include "tb_shn_tests_qos.svh"
  `include "tb_shn_tests_kill.svh"
  `include "tb_shn_tests_audit.svh"
  `include "tb_shn_cover.svh"
  `include "tb_shn_tests_cover.svh"
  `include "tb_shn_tests_lanes.svh"
  `include "tb_shn_tests_closure.svh"
  `include "tb_shn_tests_stress.svh"
  `include "tb_shn_tests_ports.svh"
  `include "tb_shn_tests_grant.svh"
  `include "tb_shn_tests_review.svh"
  `include "tb_shn_tests_release.svh"
  `include "tb_shn_tests_link.svh"

endmodule
