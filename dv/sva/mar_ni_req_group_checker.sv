// Ordering group table checker

`include "mar_defs.vh"

module mar_ni_req_group_checker #(
    parameter int GROUPS = `MAR_REMAP_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic [GROUPS-1:0] valid_reg,
    input logic [`MAR_AXI_ID_W-1:0] id_reg[0:GROUPS-1],
    input logic [`MAR_NODE_W-1:0] node_reg[0:GROUPS-1],
    input logic [GROUPS-1:0] decerr_reg,
    input logic [GROUPS-1:0] path_reg,
    input logic [GROUPS-1:0] lane_reg
);

  localparam int RECORD_W = `MAR_AXI_ID_W + `MAR_NODE_W + 3;

  // Keep every record of a group in flight, since its AXI ID, destination, PATH and LANE
  // decide the order of transactions already issued
  for (genvar g = 0; g < GROUPS; g++) begin : g_stable
    logic [RECORD_W-1:0] record;
    logic [RECORD_W-1:0] record_last;
    logic valid_last;

    assign record = {id_reg[g], node_reg[g], decerr_reg[g], path_reg[g], lane_reg[g]};

    always_ff @(posedge clk) begin
      record_last <= record;
      valid_last  <= rst_n && valid_reg[g];
    end

    a_group_record_stable :
    assert property (@(posedge clk) disable iff (!rst_n) valid_reg[g] && valid_last |-> record == record_last)
    else $error("group %0d changed its record while in flight", g);
  end

endmodule

bind mar_ni_req_group mar_ni_req_group_checker u_group_checker (.*);
