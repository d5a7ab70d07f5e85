`include "cnr_ldpc_defs.vh"

`ifndef CNR_LDPC_CODES_FILE
`define CNR_LDPC_CODES_FILE "cnr_ldpc_codes.vh"
`endif

module cnr_ldpc_code_rom (
    input  wire [    `CNR_LDPC_CODE_W-1:0] code_id,
    input  wire [`CNR_LDPC_EDGE_IDX_W-1:0] edge_index,
    output wire [    `CNR_LDPC_EDGE_W-1:0] edge_word,
    output wire [`CNR_LDPC_EDGE_IDX_W-1:0] edges,
    output wire [   `CNR_LDPC_LAYER_W-1:0] layers
);

`include `CNR_LDPC_CODES_FILE

  assign edge_word = cnr_ldpc_edge(code_id, edge_index);
  assign edges = cnr_ldpc_code_edges(code_id);
  assign layers = cnr_ldpc_code_layers(code_id);

endmodule
