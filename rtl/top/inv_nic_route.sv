// =============================================================================
// inv_nic_route.sv : tables ready and per-port result valid
// =============================================================================

`include "inv_assert.svh"

module inv_nic_route
  import inv_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 lookup_ready_i,
    input  logic                 age_ready_i,
    output logic                 tables_ready_o,
    input  logic                 result_valid_i,
    input  logic [    SRC_W-1:0] result_src_i,
    output logic [NUM_PORTS-1:0] res_valid_o
);

  // registered so that ingress and ctrl see one edge of the sweep end
  logic tables_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tables_ready_q <= 1'b0;
    end else begin
      tables_ready_q <= lookup_ready_i && age_ready_i;
    end
  end

  assign tables_ready_o = tables_ready_q;

  // result to the editor of its source port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    localparam logic [SRC_W-1:0] PORT_ID = SRC_W'(port);

    assign res_valid_o[port] = result_valid_i && (result_src_i == PORT_ID);
  end

  `INV_ASSERT_KNOWN(tables_ready_known, tables_ready_o)

endmodule
