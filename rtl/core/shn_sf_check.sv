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

  logic [SfWays-1:0] sec;
  logic              lru_sec;
  logic              lru_ded;
  logic [  LruW-1:0] lru_fixed;

  // Check every way, keeping the stored check bits for a bad way
  for (genvar w = 0; w < SfWays; w++) begin : g_way
    logic [EntryW-1:0] fixed;

    shn_secded_dec #(
        .DataW(EntryW)
    ) u_dec (
        .data_i(word_i.ways[w].entry),
        .ecc_i (word_i.ways[w].ecc),
        .data_o(fixed),
        .sec_o (sec[w]),
        .ded_o (ded_o[w])
    );

    assign ways_o[w].entry = sf_entry_t'(fixed);
    assign ways_o[w].ecc   = word_i.ways[w].ecc;
  end

  // Check the LRU state
  shn_secded_dec #(
      .DataW(LruW)
  ) u_lru_dec (
      .data_i(word_i.lru),
      .ecc_i (word_i.lru_ecc),
      .data_o(lru_fixed),
      .sec_o (lru_sec),
      .ded_o (lru_ded)
  );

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

endmodule
