// Maintenance and APB registers
module shn_maint
  import shn_pkg::*;
  import shn_cfg_pkg::*;
#(
    parameter int NumSlices = 1,
    parameter int SliceId = 0,
    parameter int NumErrSrc = 6
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // APB
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic [11:0]                   paddr_i,
    input  logic [31:0]                   pwdata_i,
    output logic [31:0]                   prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    // error events
    input  logic [NumErrSrc-1:0]          err_valid_i,
    input  err_evt_t [NumErrSrc-1:0]      err_i,
    // status and control
    input  logic                          init_busy_i,
    output agent_mask_t                   active_o,
    output logic                          irq_o
);
endmodule
