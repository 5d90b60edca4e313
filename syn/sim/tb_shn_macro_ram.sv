// Macro tiling and FIFO testbench
module tb_shn_macro_ram;

  localparam int Cycles = 20000;

  localparam int Configs = 13;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic done = 1'b0;
  int errors[Configs];
  int reads[Configs];

  always #5 clk = ~clk;

  // pulse the reset before the first edge
  initial begin
    #1 rst_n = 1'b0;
    #2 rst_n = 1'b1;
  end

  // Cover every macro type, several columns and more than one row
  tb_ram_1p_check #(
      .Width(960),
      .Depth(256)
  ) u_sf_bank (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[0]),
      .reads_o (reads[0])
  );

  tb_ram_1p_check #(
      .Width(300),
      .Depth(48)
  ) u_shallow (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[1]),
      .reads_o (reads[1])
  );

  tb_ram_1p_check #(
      .Width(80),
      .Depth(3000)
  ) u_deep (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[2]),
      .reads_o (reads[2])
  );

  tb_ram_1r1w_check #(
      .Width(576),
      .Depth(8)
  ) u_wbb (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[3]),
      .reads_o (reads[3])
  );

  tb_ram_1r1w_check #(
      .Width(576),
      .Depth(56)
  ) u_line (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[4]),
      .reads_o (reads[4])
  );

  tb_ram_1r1w_check #(
      .Width(64),
      .Depth(144)
  ) u_mask (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[5]),
      .reads_o (reads[5])
  );

  tb_ram_1r1w_check #(
      .Width(85),
      .Depth(128)
  ) u_req (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[6]),
      .reads_o (reads[6])
  );

  tb_ram_1p_check #(
      .Width     (960),
      .Depth     (256),
      .RequestReg(1'b1)
  ) u_sf_bank_reg (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[7]),
      .reads_o (reads[7])
  );

  tb_ram_1p_check #(
      .Width     (80),
      .Depth     (3000),
      .RequestReg(1'b1)
  ) u_deep_reg (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[8]),
      .reads_o (reads[8])
  );

  tb_fifo_check #(
      .Width(600),
      .Depth(4)
  ) u_fifo_wide (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[9]),
      .reads_o (reads[9])
  );

  tb_fifo_check #(
      .Width(100),
      .Depth(8)
  ) u_fifo_deep (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[10]),
      .reads_o (reads[10])
  );

  // Take write data a cycle after the request
  tb_ram_1p_check #(
      .Width     (960),
      .Depth     (256),
      .RequestReg(1'b1),
      .LateWdata (1'b1)
  ) u_sf_bank_late (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[11]),
      .reads_o (reads[11])
  );

  // Keep the head in the RAM read data
  tb_fifo_check #(
      .Width  (577),
      .Depth  (4),
      .HeadReg(1'b0)
  ) u_fifo_no_head (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_i  (done),
      .errors_o(errors[12]),
      .reads_o (reads[12])
  );

  initial begin
    int total;

    $display("macro tiling: %0d cycles of random traffic", Cycles);
    for (int i = 0; i < Cycles; i++) begin
      @(negedge clk);
      if (i % 5000 == 0) $display("macro tiling: cycle %0d", i);
    end
    done = 1'b1;
    @(negedge clk);

    // Report each configuration
    total = 0;
    for (int k = 0; k < Configs; k++) begin
      $display("macro tiling: configuration %0d, %0d reads checked, %0d errors", k, reads[k],
               errors[k]);
      total += errors[k];
      if (reads[k] < Cycles / 8) begin
        $display("macro tiling: configuration %0d checked too few reads", k);
        total++;
      end
    end
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "macro tiling: %0d errors", total);
    end
  end

endmodule

// One-port tiling against a reference array
module tb_ram_1p_check #(
    parameter  int Width      = 32,
    parameter  int Depth      = 256,
    parameter  bit RequestReg = 1'b0,
    parameter  bit LateWdata  = 1'b0,
    localparam int AddrW      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic done_i,
    output int   errors_o,
    output int   reads_o
);

  logic req;
  logic we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  logic expected_valid = 1'b0;
  logic [Width-1:0] pending;
  logic pending_valid = 1'b0;
  logic [Width-1:0] word;
  logic [Width-1:0] late_word = '0;

  shn_macro_ram_1p #(
      .Width     (Width),
      .Depth     (Depth),
      .RequestReg(RequestReg),
      .LateWdata (LateWdata)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  initial begin
    errors_o = 0;
    reads_o = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill every word once so that reads are always defined
    for (int a = 0; a < Depth; a++) begin
      @(negedge clk_i);
      req  = 1'b1;
      we   = 1'b1;
      addr = AddrW'(a);
      word = random_word();
      drive_wdata(word);
      model[a] = word;
    end

    // Drive random reads, writes and idle cycles
    while (!done_i) begin
      @(negedge clk_i);
      if (expected_valid && rdata !== expected) begin
        errors_o++;
        if (errors_o < 5) $display("%m: read %h, expected %h", rdata, expected);
      end

      // a registered request reads one cycle later
      if (pending_valid) begin
        expected = pending;
        expected_valid = 1'b1;
        pending_valid = 1'b0;
      end

      req  = ($urandom % 4) != 0;
      we   = ($urandom % 2) != 0;
      addr = AddrW'($urandom % Depth);
      word = random_word();
      drive_wdata(word);
      if (req && !we && RequestReg) begin
        pending = model[addr];
        pending_valid = 1'b1;
        reads_o++;
      end else if (req && !we) begin
        expected = model[addr];
        expected_valid = 1'b1;
        reads_o++;
      end
      if (req && we) model[addr] = word;
    end
  end

  // With LateWdata the data of a request goes out in the next cycle
  task automatic drive_wdata(input logic [Width-1:0] next);
    if (LateWdata) begin
      wdata = late_word;
      late_word = next;
    end else begin
      wdata = next;
    end
  endtask

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int b = 0; b < Width; b += 32) word = (word << 32) | Width'($urandom);
    return word;
  endfunction

endmodule

// Register-file tiling against a reference array
module tb_ram_1r1w_check #(
    parameter  int Width = 64,
    parameter  int Depth = 128,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic done_i,
    output int   errors_o,
    output int   reads_o
);

  logic we;
  logic re;
  logic [AddrW-1:0] waddr;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] wmask;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  logic expected_valid = 1'b0;

  shn_macro_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  initial begin
    errors_o = 0;
    reads_o = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;

    // Fill every word once with a full mask
    for (int a = 0; a < Depth; a++) begin
      @(negedge clk_i);
      we = 1'b1;
      waddr = AddrW'(a);
      wdata = random_word();
      wmask = '1;
      model[a] = wdata;
    end

    // Drive random masked writes and reads, often to the same word
    while (!done_i) begin
      @(negedge clk_i);
      if (expected_valid && rdata !== expected) begin
        errors_o++;
        if (errors_o < 5) $display("%m: read %h, expected %h", rdata, expected);
      end
      we    = ($urandom % 3) != 0;
      re    = ($urandom % 3) != 0;
      waddr = AddrW'($urandom % Depth);
      raddr = ($urandom % 4 == 0) ? waddr : AddrW'($urandom % Depth);
      wdata = random_word();
      wmask = random_word();
      if (re) begin
        expected = model[raddr];
        expected_valid = 1'b1;
        reads_o++;
      end
      if (we) model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
    end
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int b = 0; b < Width; b += 32) word = (word << 32) | Width'($urandom);
    return word;
  endfunction

endmodule

// RAM-backed FIFO against a queue
module tb_fifo_check #(
    parameter int Width   = 600,
    parameter int Depth   = 4,
    parameter bit HeadReg = 1'b1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic done_i,
    output int   errors_o,
    output int   reads_o
);

  typedef logic [Width-1:0] word_t;
  localparam int CountW = $clog2(Depth + 1);

  logic push;
  logic pop;
  word_t wdata;
  word_t rdata;
  logic empty;
  logic full;
  logic [CountW-1:0] count;
  word_t model[$];
  int hidden = 0;

  shn_fifo #(
      .T      (word_t),
      .Depth  (Depth),
      .HeadReg(HeadReg)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (wdata),
      .pop_i  (pop),
      .data_o (rdata),
      .empty_o(empty),
      .full_o (full),
      .count_o(count)
  );

  initial begin
    errors_o = 0;
    reads_o = 0;
    push = 1'b0;
    pop = 1'b0;
    wdata = '0;

    // Push and pop at random rates, often both in one cycle
    while (!done_i) begin
      @(negedge clk_i);
      if (int'(count) != model.size() || (HeadReg && empty != (model.size() == 0))) begin
        errors_o++;
        if (errors_o < 5) $display("%m: count %0d, expected %0d", count, model.size());
      end
      if (!empty && (model.size() == 0 || rdata !== model[0])) begin
        errors_o++;
        if (errors_o < 5) $display("%m: head %h, expected %h", rdata, model[0]);
      end

      // Without a head register a pushed entry must show within two cycles
      hidden = (empty && model.size() > 0) ? hidden + 1 : 0;
      if (hidden > 2) begin
        errors_o++;
        if (errors_o < 5) $display("%m: head hidden for %0d cycles", hidden);
      end

      pop  = !empty && ($urandom % 3) != 0;
      push = (!full || pop) && ($urandom % 3) != 0;
      for (int b = 0; b < Width; b += 32) wdata = (wdata << 32) | Width'($urandom);
      if (pop) begin
        void'(model.pop_front());
        reads_o++;
      end
      if (push) model.push_back(wdata);
    end
  end

endmodule
