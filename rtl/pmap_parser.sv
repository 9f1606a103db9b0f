module pmap_parser
  import pmap_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          pipe_en,
    input  pkt_ctrl_t                                     ingress_parser_ctrl_s0,
    input  logic          [HDR_W-1:0]                     ingress_parser_header_s0,
    input  maint_t                                        ingress_parser_maint_s0,
    input  parser_entry_t [      1:0][PARSER_ENTRIES-1:0] ctrl_parser_table,
    output pkt_ctrl_t                                     parser_class_ctrl_s12,
    output phv_t                                          parser_class_phv_s12,
    output maint_t                                        parser_class_maint_s12,
    output parse_status_e                                 parser_class_status_s12
);

  // layer boundaries, entry l holds the record at S(2l)
  pkt_ctrl_t                              layer_ctrl        [PARSER_LAYERS+1];
  logic          [             HDR_W-1:0] layer_header      [PARSER_LAYERS+1];
  maint_t                                 layer_maint       [PARSER_LAYERS+1];
  phv_t                                   layer_phv         [PARSER_LAYERS+1];
  logic          [    PARSER_STATE_W-1:0] layer_state       [PARSER_LAYERS+1];
  logic          [PARSER_LOOKAHEAD_W-1:0] layer_lookahead   [PARSER_LAYERS+1];
  hdr_offset_t                            layer_offset      [PARSER_LAYERS+1];
  parse_status_e                          layer_status      [PARSER_LAYERS+1];

  // parse start at S0
  logic                                   ingress_packet_s0;

  assign ingress_packet_s0 = ingress_parser_ctrl_s0.valid &&
      (ingress_parser_ctrl_s0.maint_op == MAINT_NONE);

  assign layer_ctrl[0] = ingress_parser_ctrl_s0;
  assign layer_header[0] = ingress_parser_header_s0;
  assign layer_maint[0] = ingress_parser_maint_s0;
  assign layer_phv[0] = '0;
  assign layer_state[0] = ingress_packet_s0 ? ingress_parser_ctrl_s0.carrier_cfg.parse_start :
      PARSER_STATE_DONE;
  assign layer_lookahead[0] = {ingress_parser_header_s0[7:0], ingress_parser_header_s0[15:8]};
  assign layer_offset[0] = '0;
  assign layer_status[0] = PARSE_OK;

  for (genvar layer = 0; layer < PARSER_LAYERS; layer++) begin : g_layer
    pmap_parser_layer #(
        .LAST_LAYER(layer == PARSER_LAYERS - 1)
    ) u_layer (
        .clk              (clk),
        .rst_n            (rst_n),
        .pipe_en          (pipe_en),
        .ctrl_parser_table(ctrl_parser_table),
        .in_ctrl          (layer_ctrl[layer]),
        .in_header        (layer_header[layer]),
        .in_maint         (layer_maint[layer]),
        .in_phv           (layer_phv[layer]),
        .in_state         (layer_state[layer]),
        .in_lookahead     (layer_lookahead[layer]),
        .in_offset        (layer_offset[layer]),
        .in_status        (layer_status[layer]),
        .out_ctrl         (layer_ctrl[layer+1]),
        .out_header       (layer_header[layer+1]),
        .out_maint        (layer_maint[layer+1]),
        .out_phv          (layer_phv[layer+1]),
        .out_state        (layer_state[layer+1]),
        .out_lookahead    (layer_lookahead[layer+1]),
        .out_offset       (layer_offset[layer+1]),
        .out_status       (layer_status[layer+1])
    );
  end

  assign parser_class_ctrl_s12 = layer_ctrl[PARSER_LAYERS];
  assign parser_class_phv_s12 = layer_phv[PARSER_LAYERS];
  assign parser_class_maint_s12 = layer_maint[PARSER_LAYERS];
  assign parser_class_status_s12 = layer_status[PARSER_LAYERS];

endmodule
