// Netlist read tests, small build
`timescale 1ns / 1ps

module tb_shn_gls;

  // Small-build flit widths and fields
  localparam int ReqW = 81;
  localparam int RspW = 36;
  localparam int DatW = 609;
  localparam int SnpW = 76;
  localparam int AxW = 76;
  localparam int WBeatW = 577;
  localparam int BRespW = 10;
  localparam int RBeatW = 523;

  localparam logic [4:0] HomeNode = 5'd24;
  localparam logic [4:0] Agent = 5'd3;
  localparam logic [7:0] ReqTxn = 8'h35;
  localparam logic [4:0] Reader = 5'd6;
  localparam logic [7:0] ReaderTxn = 8'h5c;
  localparam logic [41:0] Line = 42'h2_7a5c_3e19;
  localparam int WatchdogCycles = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic req_valid = 1'b0;
  logic [ReqW-1:0] req_flit = '0;
  logic req_credit;
  logic rsp_valid = 1'b0;
  logic [RspW-1:0] rsp_flit = '0;
  logic rsp_credit;
  logic rsp_credit_unused;
  logic dat_valid = 1'b0;
  logic [DatW-1:0] dat_flit = '0;
  logic dat_credit;
  logic snp_valid_out;
  logic [SnpW-1:0] snp_flit_out;
  logic snp_credit = 1'b0;
  logic rsp_valid_out;
  logic [RspW-1:0] rsp_flit_out;
  logic rsp_credit_in = 1'b0;
  logic dat_valid_out;
  logic [DatW-1:0] dat_flit_out;
  logic dat_credit_in = 1'b0;
  logic aw_valid;
  logic [AxW-1:0] aw;
  logic w_valid;
  logic [WBeatW-1:0] w;
  logic b_ready;
  logic ar_valid;
  logic [AxW-1:0] ar;
  logic r_valid = 1'b0;
  logic [RBeatW-1:0] r = '0;
  logic r_ready;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int errors = 0;
  int cycle = 0;
  int req_credits = 0;
  int rsp_credits = 0;
  int dat_credits = 0;
  int snp_flits = 0;
  int rsp_flits = 0;
  int dat_flits = 0;
  int ar_count = 0;
  int aw_count = 0;
  logic [AxW-1:0] ar_seen;
  logic [SnpW-1:0] snp_seen;
  logic [DatW-1:0] dat_seen;
  logic [511:0] line_data;

  shn_top u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_flit_i  (req_flit),
      .req_credit_o(req_credit),
      .rsp_valid_i ({1'b0, rsp_valid}),
      .rsp_flit_i  ({{RspW{1'b0}}, rsp_flit}),
      .rsp_credit_o({rsp_credit_unused, rsp_credit}),
      .dat_valid_i (dat_valid),
      .dat_flit_i  (dat_flit),
      .dat_credit_o(dat_credit),
      .snp_valid_o (snp_valid_out),
      .snp_flit_o  (snp_flit_out),
      .snp_credit_i(snp_credit),
      .rsp_valid_o (rsp_valid_out),
      .rsp_flit_o  (rsp_flit_out),
      .rsp_credit_i(rsp_credit_in),
      .dat_valid_o (dat_valid_out),
      .dat_flit_o  (dat_flit_out),
      .dat_credit_i(dat_credit_in),
      .aw_valid_o  (aw_valid),
      .aw_o        (aw),
      .aw_ready_i  (1'b1),
      .w_valid_o   (w_valid),
      .w_o         (w),
      .w_ready_i   (1'b1),
      .b_valid_i   (1'b0),
      .b_i         ({BRespW{1'b0}}),
      .b_ready_o   (b_ready),
      .ar_valid_o  (ar_valid),
      .ar_o        (ar),
      .ar_ready_i  (1'b1),
      .r_valid_i   (r_valid),
      .r_i         (r),
      .r_ready_o   (r_ready),
      .psel_i      (1'b0),
      .penable_i   (1'b0),
      .pwrite_i    (1'b0),
      .paddr_i     (15'd0),
      .pwdata_i    (32'd0),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq)
  );

  always #5 clk = ~clk;

  // Count port events on every rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (req_credit === 1'b1) req_credits <= req_credits + 1;
      if (rsp_credit === 1'b1) rsp_credits <= rsp_credits + 1;
      if (dat_credit === 1'b1) dat_credits <= dat_credits + 1;
      if (snp_valid_out === 1'b1) begin
        snp_flits <= snp_flits + 1;
        snp_seen  <= snp_flit_out;
      end
      if (rsp_valid_out === 1'b1) rsp_flits <= rsp_flits + 1;
      if (aw_valid === 1'b1) aw_count <= aw_count + 1;
      if (ar_valid === 1'b1) begin
        ar_count <= ar_count + 1;
        ar_seen  <= ar;
      end
      if (dat_valid_out === 1'b1) begin
        dat_flits <= dat_flits + 1;
        dat_seen  <= dat_flit_out;
      end
    end
  end

  // Check that control outputs are known from the second cycle after reset
  logic [2:0] out_of_reset = '0;

  always @(posedge clk) begin
    out_of_reset <= rst_n ? {out_of_reset[1:0], 1'b1} : 3'b000;
    if (out_of_reset[2]) begin
      // Icarus reports X for $isunknown of a concatenation, so the
      // reduction XOR is compared with X instead.
      if ((^{
                req_credit,
                rsp_credit,
                dat_credit,
                snp_valid_out,
                rsp_valid_out,
                dat_valid_out,
                aw_valid,
                w_valid,
                b_ready,
                ar_valid,
                r_ready,
                pready,
                pslverr,
                irq
              }) === 1'bx) begin
        errors++;
        if (errors < 5)
          $display(
              "gls: cycle %0d, unknown control output (credits %b%b%b, valids %b%b%b, axi %b%b%b%b%b, apb %b%b, irq %b)",
              cycle,
              req_credit,
              rsp_credit,
              dat_credit,
              snp_valid_out,
              rsp_valid_out,
              dat_valid_out,
              aw_valid,
              w_valid,
              b_ready,
              ar_valid,
              r_ready,
              pready,
              pslverr,
              irq
          );
      end
    end
  end

  task automatic step(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_req(input logic [ReqW-1:0] flit);
    req_flit  = flit;
    req_valid = 1'b1;
    step(1);
    req_valid = 1'b0;
  endtask

  task automatic send_rsp(input logic [RspW-1:0] flit);
    rsp_flit  = flit;
    rsp_valid = 1'b1;
    step(1);
    rsp_valid = 1'b0;
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("gls: FAIL %s", what);
    end else begin
      $display("gls: ok   %s", what);
    end
  endtask

  initial begin
    // Assert reset with an edge, so the asynchronous resets act at once
    $display("gls: reset from X");
    #1 rst_n = 1'b0;
    step(10);
    rst_n = 1'b1;

    // Return outbound credits, one a cycle
    step(1);
    for (int i = 0; i < 4; i++) begin
      snp_credit = 1'b1;
      rsp_credit_in = 1'b1;
      dat_credit_in = 1'b1;
      step(1);
    end
    snp_credit = 1'b0;
    rsp_credit_in = 1'b0;
    dat_credit_in = 1'b0;

    // Wait for the initialization sweep and the inbound credits
    $display("gls: waiting for inbound credits");
    while (req_credits < 12 && cycle < WatchdogCycles) step(1);
    step(20);
    check(req_credits == 12, $sformatf("12 REQ credits after the sweep (%0d)", req_credits));
    check(rsp_credits == 12, $sformatf("12 RSP credits (%0d)", rsp_credits));
    check(dat_credits == 4, $sformatf("4 DAT credits (%0d)", dat_credits));

    // Send ReadShared to an uncached line
    $display("gls: ReadShared from agent %0d, line %h", Agent, Line);
    send_req({4'd0, Agent, HomeNode, ReqTxn, Line, 6'd0, 2'd0, 1'b1, 4'd0, 3'd0, 1'b0});

    // Expect one AR for the line
    while (ar_count == 0 && cycle < WatchdogCycles) step(1);
    check(ar_count == 1, "one AR issued");
    check(ar_seen[67:20] == {Line, 6'd0}, $sformatf("AR address %h", ar_seen[67:20]));
    check(ar_seen[19:12] == 8'd0 && ar_seen[11:9] == 3'd6 && ar_seen[8:7] == 2'd1,
          "AR one 64-byte INCR beat");
    check(ar_seen[6:3] == 4'b0011 && ar_seen[2:0] == 3'b000, "AR cache and prot");

    // Return the line after a few cycles
    for (int i = 0; i < 16; i++) line_data[32*i+:32] = 32'h1000_0000 + i * 32'h0101_0101;
    step(6);
    r = {ar_seen[75:68], line_data, 2'b00, 1'b1};
    r_valid = 1'b1;
    step(1);
    while (r_ready !== 1'b1 && cycle < WatchdogCycles) step(1);
    r_valid = 1'b0;

    // Expect CompData in E with the line
    while (dat_flits == 0 && cycle < WatchdogCycles) step(1);
    check(dat_flits == 1, "one CompData sent");
    check(dat_seen[608:607] == 2'd0, "DAT opcode CompData");
    check(dat_seen[606:602] == HomeNode && dat_seen[601:597] == Agent, "DAT source and target");
    check(dat_seen[596:589] == ReqTxn, "DAT carries the request txn");
    check(dat_seen[580:578] == 3'd2, $sformatf("granted state E (%0d)", dat_seen[580:578]));
    check(dat_seen[577] == 1'b0 && dat_seen[576] == 1'b0, "clean, no error");
    check(dat_seen[575:512] == '1, "byte mask all ones");
    check(dat_seen[511:0] == line_data, "line data from memory");

    // Acknowledge with the home transaction ID
    step(2);
    send_rsp({3'd5, Agent, HomeNode, dat_seen[588:581], 8'd0, 3'd0, 1'b0, 1'b0, 2'd0});
    step(40);

    // Nothing else leaves the home
    check(rsp_credits == 13, "RSP credit returned for CompAck");
    check(req_credits == 13, "REQ credit returned for ReadShared");
    check(snp_flits == 0 && rsp_flits == 0 && aw_count == 0, "no snoop, response or write");
    check(ar_count == 1 && dat_flits == 1, "no second AR or CompData");

    // Read the line from a second agent while the first holds it in E
    $display("gls: ReadShared from agent %0d, line %h, owned by agent %0d", Reader, Line, Agent);
    send_req({4'd0, Reader, HomeNode, ReaderTxn, Line, 6'd0, 2'd0, 1'b1, 4'd0, 3'd0, 1'b0});

    // Expect SnpSharedFwd to the owner, naming the reader
    while (snp_flits == 0 && cycle < WatchdogCycles) step(1);
    check(snp_flits == 1, "one snoop sent");
    check(snp_seen[75:73] == 3'd0, $sformatf("snoop opcode SnpSharedFwd (%0d)", snp_seen[75:73]));
    check(snp_seen[72:68] == HomeNode && snp_seen[67:63] == Agent, "snoop source and target");
    check(snp_seen[54:13] == Line, $sformatf("snoop address %h", snp_seen[54:13]));
    check(snp_seen[12:8] == Reader && snp_seen[7:0] == ReaderTxn, "snoop names the reader");

    // Answer as the owner, which forwards the line and keeps it in O
    step(3);
    send_rsp({3'd4, Agent, HomeNode, snp_seen[62:55], 8'd0, 3'd3, 1'b1, 1'b0, 2'd0});

    // Acknowledge as the reader with the home transaction ID of the snoop
    step(2);
    send_rsp({3'd5, Reader, HomeNode, snp_seen[62:55], 8'd0, 3'd0, 1'b0, 1'b0, 2'd0});
    step(40);

    // The home neither reads memory nor answers the reader itself
    check(rsp_credits == 15, $sformatf(
          "RSP credits returned for SnpResp and CompAck (%0d)", rsp_credits));
    check(req_credits == 14, "REQ credit returned for the second ReadShared");
    check(ar_count == 1 && dat_flits == 1 && rsp_flits == 0 && aw_count == 0,
          "no AR, data, response or write for the forwarded read");
    check(snp_flits == 1, "no second snoop");

    if (errors == 0 && cycle < WatchdogCycles) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "gls: %0d errors at cycle %0d", errors, cycle);
    end
  end

endmodule
