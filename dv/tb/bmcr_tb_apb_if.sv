`timescale 1ns / 1ps

interface bmcr_tb_apb_if (
    input logic clk
);

  import bmcr_pkg::*;

  bmcr_apb_req_t req;
  bmcr_apb_rsp_t rsp;

endinterface
