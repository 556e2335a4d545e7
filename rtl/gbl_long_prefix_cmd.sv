// Command intake of the long-prefix engine: handshake, range check, route and new words
module gbl_long_prefix_cmd
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned HostWordWidth = $bits(gbl_host_way_t) + 1,
    localparam int unsigned TernaryWordWidth = $bits(gbl_ternary_t) + 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                idle_i,
    input  logic                                cmd_valid_i,
    output logic                                cmd_ready_o,
    input  gbl_eng_cmd_t                        cmd_i,
    output logic                                cmd_accept_o,
    output logic         [        VrfWidth-1:0] cmd_vrf_o,
    output logic         [       AddrWidth-1:0] cmd_addr_o,
    output logic         [        VrfWidth-1:0] vrf_o,
    output logic         [        LenWidth-1:0] len_o,
    output logic         [       AddrWidth-1:0] mask_o,
    output logic         [       AddrWidth-1:0] addr_o,
    output logic                                range_bad_o,
    output logic                                is_host_o,
    output logic                                is_add_o,
    output logic                                is_modify_o,
    output logic                                is_prune_o,
    output logic         [   HostWordWidth-1:0] host_word_o,
    output logic         [TernaryWordWidth-1:0] ternary_word_o
);

  localparam logic [LenWidth-1:0] MinLen = LenWidth'(65);
  localparam logic [LenWidth-1:0] HostLen = LenWidth'(128);

  function automatic logic [AddrWidth-1:0] prefix_mask(input logic [LenWidth-1:0] len);
    logic [AddrWidth-1:0] mask;
    for (int unsigned pos = 0; pos < AddrWidth; pos++) begin
      mask[AddrWidth-1-pos] = LenWidth'(pos) < len;
    end
    return mask;
  endfunction

  // Not ready in reset, nor in the first clock after it
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign cmd_ready_o  = out_of_reset_q && idle_i;
  assign cmd_accept_o = cmd_valid_i && cmd_ready_o;

  // Header and payload
  logic [ LenWidth-1:0] cmd_len;
  logic [AddrWidth-1:0] cmd_mask;
  logic                 cmd_family;
  logic                 cmd_known_op;
  logic                 cmd_has_fwd;
  logic                 cmd_fwd_rsvd;
  logic                 cmd_range_bad;

  assign cmd_vrf_o = cmd_i.hdr.arg[RouteArgVrfLsb+:VrfWidth];
  assign cmd_len = cmd_i.hdr.arg[RouteArgLenLsb+:LenWidth];
  assign cmd_family = cmd_i.hdr.arg[RouteArgFamilyBit];
  assign cmd_mask = prefix_mask(cmd_len);
  assign cmd_addr_o = {cmd_i.payload[0], cmd_i.payload[1]} & cmd_mask;
  assign cmd_known_op = cmd_i.hdr.opcode inside {OpRouteAdd, OpRouteDelete, OpRouteModify,
                                                 OpRoutePrune};
  assign cmd_has_fwd = cmd_i.hdr.opcode inside {OpRouteAdd, OpRouteModify};

  // The forwarding beat holds the index in its low bits and nothing above
  assign cmd_fwd_rsvd = cmd_has_fwd && (cmd_i.payload[2][CmdDataWidth-1:FwdWidth] != '0);
  assign cmd_range_bad = !cmd_known_op || (cmd_family != FamilyV6) ||
      (32'(cmd_vrf_o) >= VrfCount) || (cmd_len < MinLen) || (cmd_len > HostLen) || cmd_fwd_rsvd;

  // Fields held for the command
  logic     [7:0] op_q;
  gbl_fwd_t       fwd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q        <= '0;
      vrf_o       <= '0;
      len_o       <= '0;
      mask_o      <= '0;
      addr_o      <= '0;
      fwd_q       <= '0;
      range_bad_o <= 1'b0;
    end else if (cmd_accept_o) begin
      op_q        <= cmd_i.hdr.opcode;
      vrf_o       <= cmd_vrf_o;
      len_o       <= cmd_len;
      mask_o      <= cmd_mask;
      addr_o      <= cmd_addr_o;
      fwd_q       <= gbl_fwd_t'(cmd_i.payload[2][FwdWidth-1:0]);
      range_bad_o <= cmd_range_bad;
    end
  end

  assign is_host_o   = len_o == HostLen;
  assign is_add_o    = op_q == OpRouteAdd;
  assign is_modify_o = op_q == OpRouteModify;
  assign is_prune_o  = op_q == OpRoutePrune;

  // New words
  gbl_host_way_t host_entry;
  gbl_ternary_t  ternary_entry;

  assign host_entry.valid = 1'b1;
  assign host_entry.vrf = vrf_o;
  assign host_entry.addr = addr_o;
  assign host_entry.fwd = fwd_q;
  assign host_word_o = {^host_entry, host_entry};

  assign ternary_entry.valid = 1'b1;
  assign ternary_entry.vrf = vrf_o;
  assign ternary_entry.len = len_o;
  assign ternary_entry.addr = addr_o;
  assign ternary_entry.fwd = fwd_q;
  assign ternary_word_o = {^ternary_entry, ternary_entry};

endmodule
