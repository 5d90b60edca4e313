// Filter set check and correction
module shn_sf_check
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input  sf_set_t                word_i,
    output sf_way_t   [SfWays-1:0] ways_o,
    output logic      [  LruW-1:0] lru_o,
    output logic      [SfWays-1:0] ded_o,
    output logic                   err_valid_o,
    output err_code_e              err_code_o,
    output logic      [       7:0] err_way_o
);

  `include "shn_assert.svh"

  // Name the LRU field as way SfWays in the error log
  localparam logic [7:0] LruWay = 8'hff;

  logic [ SfWays-1:0] sec;
  logic               lru_sec;
  logic               lru_ded;
  logic [   LruW-1:0] lru_fixed;
  logic [LruEccW-1:0] lru_fixed_ecc;

  // Correct every way as a whole codeword, so that it can be written back
  // without a new encode. An uncorrectable way comes out as stored.
  for (genvar w = 0; w < SfWays; w++) begin : g_way
    logic [   EntryW-1:0] fixed;
    logic [EntryEccW-1:0] fixed_ecc;

    shn_secded_dec #(
        .DataW(EntryW)
    ) u_dec (
        .data_i(word_i.ways[w].entry),
        .ecc_i (word_i.ways[w].ecc),
        .data_o(fixed),
        .ecc_o (fixed_ecc),
        .sec_o (sec[w]),
        .ded_o (ded_o[w])
    );

    assign ways_o[w].entry = sf_entry_t'(fixed);
    assign ways_o[w].ecc   = fixed_ecc;
  end

  // Check the LRU state
  shn_secded_dec #(
      .DataW(LruW)
  ) u_lru_dec (
      .data_i(word_i.lru),
      .ecc_i (word_i.lru_ecc),
      .data_o(lru_fixed),
      .ecc_o (lru_fixed_ecc),
      .sec_o (lru_sec),
      .ded_o (lru_ded)
  );

  // The LRU field is encoded again at S5 whether or not it changes.
  logic unused_lru_ecc;

  assign unused_lru_ecc = ^lru_fixed_ecc;

  // A lost LRU state restarts from the all-zero order, which is a valid one.
  assign lru_o = lru_ded ? '0 : lru_fixed;

  // Report one error, double before single, lowest way first
  always_comb begin
    err_valid_o = 1'b1;
    err_code_o  = ErrSfDed;
    err_way_o   = '0;
    if (|ded_o) begin
      for (int w = SfWays - 1; w >= 0; w--) begin
        if (ded_o[w]) err_way_o = 8'(w);
      end
    end else if (lru_ded) begin
      err_way_o = LruWay;
    end else if (|sec) begin
      err_code_o = ErrSfSec;
      for (int w = SfWays - 1; w >= 0; w--) begin
        if (sec[w]) err_way_o = 8'(w);
      end
    end else if (lru_sec) begin
      err_code_o = ErrSfSec;
      err_way_o  = LruWay;
    end else begin
      err_valid_o = 1'b0;
      err_code_o  = ErrNone;
    end
  end

  `SHN_ASSERT_COMB(error_reported_a, err_valid_o == (|{ded_o, sec, lru_sec, lru_ded}))
  `SHN_ASSERT_COMB(double_first_a, (err_code_o == ErrSfDed) == (|ded_o || lru_ded))
  `SHN_ASSERT_COMB(error_way_flagged_a,
                   !err_valid_o || err_way_o == LruWay || 1'((ded_o | sec) >> err_way_o))

endmodule
