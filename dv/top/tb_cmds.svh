// Route and group command tasks, included in tb_top

function automatic logic [39:0] route_arg(input int unsigned vrf, input bit family,
                                          input int unsigned len);
  logic [39:0] arg;
  arg = '0;
  arg[RouteArgVrfLsb+:VrfWidth] = VrfWidth'(vrf);
  arg[RouteArgFamilyBit] = family;
  arg[RouteArgLenLsb+:8] = 8'(len);
  return arg;
endfunction

function automatic logic [39:0] group_arg(input int unsigned group, input bit overlay);
  logic [39:0] arg;
  arg = '0;
  arg[11:0] = 12'(group);
  arg[16] = overlay;
  return arg;
endfunction

task automatic route_cmd(input logic [7:0] opcode, input int unsigned vrf, input bit family,
                         input int unsigned len, input logic [127:0] addr, input gbl_fwd_t fwd,
                         output gbl_status_e status);
  tb_cpl        packet;
  logic  [63:0] payload[$];
  payload.push_back(addr[127:64]);
  payload.push_back(addr[63:0]);
  if (opcode == OpRouteAdd || opcode == OpRouteModify) payload.push_back(64'(fwd));
  cmd_run(opcode, route_arg(vrf, family, len), payload, 1'b0, packet);
  status = cpl_status(packet);
endtask

task automatic route_add(input int unsigned vrf, input bit family, input int unsigned len,
                         input logic [127:0] addr, input gbl_fwd_t fwd, output gbl_status_e status);
  route_cmd(OpRouteAdd, vrf, family, len, addr, fwd, status);
endtask

task automatic route_delete(input int unsigned vrf, input bit family, input int unsigned len,
                            input logic [127:0] addr, output gbl_status_e status);
  route_cmd(OpRouteDelete, vrf, family, len, addr, '0, status);
endtask

task automatic route_modify(input int unsigned vrf, input bit family, input int unsigned len,
                            input logic [127:0] addr, input gbl_fwd_t fwd,
                            output gbl_status_e status);
  route_cmd(OpRouteModify, vrf, family, len, addr, fwd, status);
endtask

task automatic route_prune(input int unsigned vrf, input bit family, input int unsigned len,
                           input logic [127:0] addr, output gbl_status_e status);
  route_cmd(OpRoutePrune, vrf, family, len, addr, '0, status);
endtask

task automatic group_create(input int unsigned group, input bit overlay,
                            input int unsigned bucket_base, input int unsigned member_base,
                            input int unsigned member_limit, input int unsigned log2_size,
                            input gbl_hash_sel_e hash_sel, input bit resilient,
                            output gbl_status_e status);
  tb_cpl        packet;
  logic  [63:0] payload[$];
  logic  [63:0] beat;
  beat = '0;
  beat[19:0] = 20'(bucket_base);
  beat[39:20] = 20'(member_base);
  beat[49:40] = 10'(member_limit);
  beat[53:50] = 4'(log2_size);
  beat[55:54] = hash_sel;
  beat[56] = resilient;
  payload.push_back(beat);
  cmd_run(OpGroupCreate, group_arg(group, overlay), payload, 1'b0, packet);
  status = cpl_status(packet);
endtask

task automatic group_delete(input int unsigned group, input bit overlay,
                            output gbl_status_e status);
  tb_cpl        packet;
  logic  [63:0] payload[$];
  cmd_run(OpGroupDelete, group_arg(group, overlay), payload, 1'b0, packet);
  status = cpl_status(packet);
endtask

task automatic member_cmd(input logic [7:0] opcode, input int unsigned group, input bit overlay,
                          input int unsigned slot, input int unsigned target,
                          input int unsigned weight, output gbl_status_e status);
  tb_cpl        packet;
  logic  [63:0] payload[$];
  logic  [63:0] beat;
  beat = '0;
  beat[15:0] = 16'(target);
  beat[31:16] = 16'(weight);
  beat[40:32] = 9'(slot);
  payload.push_back(beat);
  cmd_run(opcode, group_arg(group, overlay), payload, 1'b0, packet);
  status = cpl_status(packet);
endtask

task automatic member_add(input int unsigned group, input bit overlay, input int unsigned slot,
                          input int unsigned target, input int unsigned weight,
                          output gbl_status_e status);
  member_cmd(OpMemberAdd, group, overlay, slot, target, weight, status);
endtask

task automatic member_remove(input int unsigned group, input bit overlay, input int unsigned slot,
                             output gbl_status_e status);
  member_cmd(OpMemberRemove, group, overlay, slot, 0, 0, status);
endtask

task automatic member_weight(input int unsigned group, input bit overlay, input int unsigned slot,
                             input int unsigned weight, output gbl_status_e status);
  member_cmd(OpMemberWeight, group, overlay, slot, 0, weight, status);
endtask

task automatic group_swap(input int unsigned group, input bit overlay,
                          input int unsigned bucket_base, input int unsigned log2_size,
                          output gbl_status_e status);
  tb_cpl        packet;
  logic  [63:0] payload[$];
  logic  [63:0] beat;
  beat = '0;
  beat[19:0] = 20'(bucket_base);
  beat[23:20] = 4'(log2_size);
  payload.push_back(beat);
  cmd_run(OpGroupSwap, group_arg(group, overlay), payload, 1'b0, packet);
  status = cpl_status(packet);
endtask
