// Gunma-TM traffic manager top level
module gtm_top
  import gtm_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int NUM_CELLS = 16384,
    parameter int TIME_W = 32,
    parameter bit PFC_EN = 1'b1,
    parameter bit WRED_EN = 1'b1,
    parameter bit MCAST_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ingress stream
    input  logic               i_s_tvalid,
    output logic               o_s_tready,
    input  logic [ DATA_W-1:0] i_s_tdata,
    input  logic [ KEEP_W-1:0] i_s_tkeep,
    input  logic               i_s_tlast,
    input  logic [TUSER_W-1:0] i_s_tuser,

    // Egress stream
    output logic                 o_m_tvalid,
    output logic [   PORT_W-1:0] o_m_tdest,
    output logic [   DATA_W-1:0] o_m_tdata,
    output logic [   KEEP_W-1:0] o_m_tkeep,
    output logic                 o_m_tlast,
    input  logic [NUM_PORTS-1:0] i_m_tready,

    // Priority flow control
    input  logic [NUM_PORTS-1:0]                                i_pfc_rx_valid,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]               i_pfc_rx_enable,
    input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][QUANTA_W-1:0] i_pfc_rx_quanta,
    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]               o_pfc_xoff,

    // Register access
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Occupancy events
    output logic     o_occ_adm_valid,
    output occ_adm_t o_occ_adm,
    output logic     o_occ_rel_valid,
    output occ_rel_t o_occ_rel
);

  // Outputs held idle until the units are connected
  assign o_s_tready = 1'b0;
  assign o_m_tvalid = 1'b0;
  assign o_m_tdest = '0;
  assign o_m_tdata = '0;
  assign o_m_tkeep = '0;
  assign o_m_tlast = 1'b0;
  assign o_pfc_xoff = '0;
  assign o_prdata = '0;
  assign o_pready = 1'b1;
  assign o_pslverr = 1'b1;
  assign o_irq = 1'b0;
  assign o_occ_adm_valid = 1'b0;
  assign o_occ_adm = '0;
  assign o_occ_rel_valid = 1'b0;
  assign o_occ_rel = '0;

endmodule
