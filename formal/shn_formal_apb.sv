// Abstract APB master
module shn_formal_apb
  import shn_pkg::*;
  import shn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // free choices
    input logic       go_i,
    input logic       write_i,
    input logic [2:0] reg_i,
    input logic [3:0] value_i,

    // agents with nothing held or outstanding
    input logic [NumCaching-1:0] idle_i,

    // APB
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [11:0] paddr_o,
    output logic [31:0] pwdata_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i,

    // observed state
    output logic [NumCaching-1:0] barred_o,
    output logic [NumCaching-1:0] pause_o,
    output logic                  flush_done_o,
    output logic                  offb_started_o,
    output logic                  viol_wait_o,
    output logic                  viol_slverr_o,
    output logic                  viol_data_o
);

  `include "shn_assert.svh"

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegActiveLo = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h020;
  localparam logic [11:0] RegIrqEnable = 12'h024;
  localparam logic [11:0] RegLogCode = 12'h030;
  localparam logic [11:0] RegFlush = 12'h080;
  localparam logic [11:0] RegOffboard = 12'h084;
  localparam logic [31:0] IdValue = 32'h5348_0100;
  localparam int StatusFlushDone = 2;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_phase_e;

  apb_phase_e phase_q;
  logic write_q;
  logic [11:0] addr_q;
  logic [31:0] wdata_q;
  logic [NumCaching-1:0] barred_q;
  logic [NumCaching-1:0] barred_d;
  logic flush_started_q;
  logic offb_started_q;
  logic flush_done_q;
  logic [2:0] viol_q;

  // ------------------------------------------------------------------
  // Access choice
  // ------------------------------------------------------------------

  logic [11:0] pick_addr;
  logic [31:0] pick_data;
  logic [NumCaching-1:0] pick_active;

  always_comb begin
    unique case (reg_i)
      3'd0: pick_addr = RegStatus;
      3'd1: pick_addr = RegFlush;
      3'd2: pick_addr = RegOffboard;
      3'd3: pick_addr = RegActiveLo;
      3'd4: pick_addr = RegIrqStatus;
      3'd5: pick_addr = RegIrqEnable;
      3'd6: pick_addr = RegLogCode;
      default: pick_addr = RegId;
    endcase
  end

  // Set an active bit only for an agent that holds nothing and has nothing
  // outstanding, and never clear one directly, because a silently dropped
  // line would stay recorded for an inactive agent.
  assign pick_active = ~barred_q | (value_i[NumCaching-1:0] & barred_q & idle_i);

  always_comb begin
    pick_data = {8{value_i}};
    unique case (reg_i)
      3'd1: pick_data = 32'(value_i[2:0]);
      3'd2: pick_data = 32'(value_i[1:0]);
      3'd3: pick_data = 32'(pick_active);
      default: ;
    endcase
  end

  // ------------------------------------------------------------------
  // Transfers: setup, then access until PREADY
  // ------------------------------------------------------------------

  logic done;
  logic accepted;

  assign psel_o = phase_q != ApbIdle;
  assign penable_o = phase_q == ApbAccess;
  assign pwrite_o = write_q;
  assign paddr_o = addr_q;
  assign pwdata_o = wdata_q;
  assign done = phase_q == ApbAccess && pready_i;
  assign accepted = done && write_q && !pslverr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= ApbIdle;
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
    end else begin
      unique case (phase_q)
        ApbIdle: begin
          if (go_i) begin
            phase_q <= ApbSetup;
            write_q <= write_i;
            addr_q  <= pick_addr;
            wdata_q <= pick_data;
          end
        end
        ApbSetup: phase_q <= ApbAccess;
        default:  if (pready_i) phase_q <= ApbIdle;
      endcase
    end
  end

  // ------------------------------------------------------------------
  // Agents whose requests the home may refuse: from an accepted
  // offboarding until a write sets the agent's active bit again
  // ------------------------------------------------------------------

  always_comb begin
    barred_d = barred_q;
    if (accepted && addr_q == RegOffboard && int'(wdata_q[5:0]) < NumCaching) begin
      barred_d[wdata_q[0+:$clog2(NumCaching)]] = 1'b1;
    end
    if (accepted && addr_q == RegActiveLo) barred_d = barred_q & ~wdata_q[NumCaching-1:0];
  end

  // ------------------------------------------------------------------
  // Checks: no wait states, errors only on refusable writes, and the
  // refusals and read values that follow from the arguments alone
  // ------------------------------------------------------------------

  logic viol_wait;
  logic viol_slverr;
  logic viol_data;

  always_comb begin
    viol_wait   = phase_q == ApbAccess && !pready_i;
    viol_slverr = 1'b0;
    viol_data   = 1'b0;
    if (done) begin
      if (pslverr_i && !(write_q && (addr_q == RegFlush || addr_q == RegOffboard ||
                                     addr_q == RegActiveLo)))
        viol_slverr = 1'b1;
      if (write_q && addr_q == RegFlush && int'(wdata_q[12:0]) >= SfSets && !pslverr_i)
        viol_slverr = 1'b1;
      if (write_q && addr_q == RegOffboard && int'(wdata_q[5:0]) >= NumCaching && !pslverr_i)
        viol_slverr = 1'b1;
      if (!write_q && addr_q == RegId && prdata_i != IdValue) viol_data = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barred_q        <= '0;
      flush_started_q <= 1'b0;
      offb_started_q  <= 1'b0;
      flush_done_q    <= 1'b0;
      viol_q          <= '0;
    end else begin
      barred_q <= barred_d;
      if (accepted && addr_q == RegFlush) flush_started_q <= 1'b1;
      if (accepted && addr_q == RegOffboard) offb_started_q <= 1'b1;
      if (done && !write_q && addr_q == RegStatus && flush_started_q && prdata_i[StatusFlushDone])
        flush_done_q <= 1'b1;
      viol_q <= {viol_data, viol_slverr, viol_wait};
    end
  end

  assign barred_o = barred_q;

  // Hold back the requests of an agent whose active bit is being set, from
  // the cycle the write is chosen, because a request sent before the write
  // ends still meets the clear bit
  always_comb begin
    pause_o = '0;
    if (phase_q == ApbIdle && go_i && write_i && pick_addr == RegActiveLo)
      pause_o = pick_active & barred_q;
    if (phase_q != ApbIdle && write_q && addr_q == RegActiveLo)
      pause_o = wdata_q[NumCaching-1:0] & barred_q;
  end
  assign flush_done_o = flush_done_q;
  assign offb_started_o = offb_started_q;
  assign {viol_data_o, viol_slverr_o, viol_wait_o} = viol_q;

  // Concurrent forms
  `SHN_ASSERT(setup_then_access_a, psel_o && !penable_o |=> psel_o && penable_o && $stable
                                   ({pwrite_o, paddr_o, pwdata_o}))
  `SHN_ASSERT(no_wait_state_a, psel_o && penable_o |-> pready_i)
  `SHN_ASSERT(read_no_error_a, psel_o && penable_o && !pwrite_o |-> !pslverr_i)
  `SHN_ASSERT(
      error_only_refusable_a,
      psel_o && penable_o && pslverr_i |-> paddr_o == RegFlush || paddr_o == RegOffboard || paddr_o == RegActiveLo)
  `SHN_ASSERT(
      flush_set_checked_a,
      psel_o && penable_o && pwrite_o && paddr_o == RegFlush && int'(pwdata_o[12:0]) >= SfSets |-> pslverr_i)
  `SHN_ASSERT(
      offboard_agent_checked_a,
      psel_o && penable_o && pwrite_o && paddr_o == RegOffboard && int'(pwdata_o[5:0]) >= NumCaching |-> pslverr_i)
  `SHN_ASSERT(id_value_a,
              psel_o && penable_o && !pwrite_o && paddr_o == RegId |-> prdata_i == IdValue)

endmodule
