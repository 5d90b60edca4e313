// Random run of the tracker arbiter harness
module tb_shn_comp_arbiter
  import shn_pkg::*;
  import shn_cfg_pkg::*;
;

  localparam int Cycles = 20000;
  localparam int Report = 5000;
  localparam int NumBounds = 3;
  localparam int ReadyBounds[NumBounds] = '{2, 3, 4};

  logic clk;
  logic rst_n;
  logic [NumBounds-1:0][NumTrk-1:0] req;
  logic [NumBounds-1:0][NumTrk-1:0] info;
  logic [NumBounds-1:0] ready;
  int seed;
  int sent_count[NumBounds];
  int longest[NumBounds];
  int failures;

  shn_comp_arbiter #(
      .NumBounds  (NumBounds),
      .ReadyBounds(ReadyBounds)
  ) u_harness (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .info_i (info),
      .ready_i(ready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Hold each request until it is sent or dropped at random, and take the
  // output within each taker's ready bound
  task automatic randomize_choices();
    for (int b = 0; b < NumBounds; b++) begin
      for (int r = 0; r < NumTrk; r++) begin
        if (!req[b][r]) req[b][r] = ($urandom % 3) == 0;
        else if (u_harness.sent_all[b][r] || ($urandom % 16) == 0) req[b][r] = 1'b0;
      end
      info[b]  = NumTrk'($urandom);
      ready[b] = ($urandom % 4) == 0 || u_harness.stall_due[b];
    end
  endtask

  // Count what each arbiter sent and the longest wait it saw
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NumBounds; b++) begin
        sent_count[b] += $countones(u_harness.sent_all[b]);
        for (int r = 0; r < NumTrk; r++) begin
          if (int'(u_harness.wait_all[b][r]) > longest[b]) begin
            longest[b] = int'(u_harness.wait_all[b][r]);
          end
        end
      end
      if (u_harness.service_bad != '0 || u_harness.inv_bad != '0) failures++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    req = '0;
    info = '0;
    ready = '0;
    failures = 0;
    for (int b = 0; b < NumBounds; b++) begin
      sent_count[b] = 0;
      longest[b] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int c = 1; c <= Cycles; c++) begin
      @(negedge clk);
      randomize_choices();
      if (c % Report == 0) begin
        $display("progress: cycle %0d, sent %0d, %0d and %0d", c, sent_count[0], sent_count[1],
                 sent_count[2]);
      end
    end
    @(posedge clk);
    for (int b = 0; b < NumBounds; b++) begin
      $display("done: ready bound %0d, %0d requests sent, longest wait %0d cycles", ReadyBounds[b],
               sent_count[b], longest[b] + 1);
    end
    if (failures == 0 && sent_count[0] >= 100 && sent_count[1] >= 100 && sent_count[2] >= 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failing cycles", failures);
    end
    $finish;
  end

endmodule
