// Lookup tests against the reference model, included in tb_top

import gbl_ref_pkg::*;
import gbl_image_pkg::*;

gbl_ref_model                 lk_model;
gbl_image                     lk_image;
bit           [PortCount-1:0] lk_live;
int unsigned                  lk_key_id;
string                        lk_cases;

// ---------------------------------------------------------------------------
// Commands in bulk
// ---------------------------------------------------------------------------

// A command with a version takes the model to that version, and keys checked
// by the versioned scoreboard see it in flight. A command whose status may also
// be one of other_ok (a full pool, say) leaves the model as it was when it gets it.
typedef struct {
  logic [7:0]       opcode;
  logic [39:0]      arg;
  int unsigned      beats;
  logic [2:0][63:0] payload;
  gbl_status_e      status;
  int               version;
  logic [15:0]      other_ok;
  bit               fence;
} lk_cmd_t;

lk_cmd_t     lk_cmd_q           [$];
int unsigned lk_cmd_window;
longint      lk_cmd_first_cycle;
longint      lk_cmd_last_cycle;
longint      lk_cmd_done;
longint      lk_cmd_status_count[int];
gbl_status_e lk_cmd_statuses    [$];

initial lk_cmd_window = 16;

function automatic void lk_queue_cmd(logic [7:0] opcode, logic [39:0] arg, int unsigned beats,
                                     logic [2:0][63:0] payload, gbl_status_e status = StOk,
                                     int version = -1);
  lk_cmd_t command;
  command.opcode = opcode;
  command.arg = arg;
  command.beats = beats;
  command.payload = payload;
  command.status = status;
  command.version = version;
  command.other_ok = '0;
  command.fence = 1'b0;
  lk_cmd_q.push_back(command);
endfunction

// Route command with its address and forwarding beats
function automatic void lk_queue_route(logic [7:0] opcode, int unsigned vrf, bit family,
                                       int unsigned len, bit [127:0] addr, gbl_fwd_t fwd,
                                       gbl_status_e status = StOk, int version = -1);
  logic [39:0] arg;
  arg = '0;
  arg[RouteArgVrfLsb+:VrfWidth] = VrfWidth'(vrf);
  arg[RouteArgFamilyBit] = family;
  arg[RouteArgLenLsb+:8] = 8'(len);
  lk_queue_cmd(opcode, arg, (opcode == OpRouteAdd || opcode == OpRouteModify) ? 3 : 2, {
               64'(fwd), addr[63:0], addr[127:64]}, status, version);
endfunction

function automatic void lk_queue_raw(int unsigned table_id, int unsigned row, word_t word,
                                     logic [1:0] mode, gbl_status_e status = StOk);
  lk_queue_cmd(OpRawWrite, tb_raw_arg(table_id, row, mode), RawBeats, word[191:0], status);
endfunction

function automatic void lk_queue_nexthop(int unsigned index, gbl_nexthop_t hop);
  lk_queue_cmd(OpNexthopWrite, 40'(index), 1, {128'b0, 64'(hop)});
endfunction

function automatic void lk_queue_seed(int unsigned vrf, gbl_seed_t seed_value);
  lk_queue_cmd(OpSeedWrite, 40'(vrf), 1, {128'b0, 64'(seed_value)});
endfunction

function automatic void lk_queue_down(int unsigned group, bit down);
  logic [39:0] arg;
  arg = 40'(group);
  arg[16] = down;
  lk_queue_cmd(OpGroupDown, arg, 0, '0);
endfunction

// Up to lk_cmd_window commands in flight; completions come back in command order
task automatic lk_run_cmds_body(input string what);
  lk_cmd_t        sent_q  [$];
  logic    [ 7:0] tag_q   [$];
  lk_cmd_t        command;
  logic    [ 7:0] tag;
  logic    [63:0] payload [$];
  tb_cpl          packet;
  int             total;
  total = lk_cmd_q.size();
  lk_cmd_first_cycle = -1;
  while (lk_cmd_q.size() != 0 || sent_q.size() != 0) begin
    while (lk_cmd_q.size() != 0 && sent_q.size() < int'(lk_cmd_window)) begin
      command = lk_cmd_q.pop_front();
      tag = next_tag();
      payload.delete();
      for (int i = 0; i < int'(command.beats); i++) payload.push_back(command.payload[i]);
      if (command.version >= 0) vsb_track(command.opcode, tag, command.version);
      cmd_push(tb_header(command.opcode, tag, command.fence, command.arg), payload);
      if (lk_cmd_first_cycle < 0) lk_cmd_first_cycle = cycle;
      sent_q.push_back(command);
      tag_q.push_back(tag);
    end
    cpl_get(packet, 100000);
    command = sent_q.pop_front();
    tag = tag_q.pop_front();
    if (packet == null) begin
      lk_fail(
          $sformatf(
          "%s: command stream stalled, %0d commands dropped", what, lk_cmd_q.size() + sent_q.size()
          ));
      lk_cmd_q.delete();
      return;
    end
    lk_cmd_last_cycle = packet.cycle;
    lk_cmd_done++;
    lk_cmd_statuses.push_back(packet.hdr.status);
    if (lk_cmd_status_count.exists(int'(packet.hdr.status)))
      lk_cmd_status_count[int'(packet.hdr.status)]++;
    else lk_cmd_status_count[int'(packet.hdr.status)] = 1;
    if (packet.hdr.opcode != command.opcode || packet.hdr.tag != tag) begin
      lk_fail($sformatf(
              "%s: completion opcode %02h tag %02h, expected opcode %02h tag %02h",
              what,
              packet.hdr.opcode,
              packet.hdr.tag,
              command.opcode,
              tag
              ));
    end else if (packet.hdr.status != command.status) begin
      // A failed command changes nothing, so the model goes back to the state before it
      if (command.version >= 0 && packet.hdr.status != StOk) lk_model.revert(command.version);
      if (packet.hdr.status > 8'd15 || !command.other_ok[packet.hdr.status[3:0]])
        lk_fail($sformatf(
                "%s: opcode %02h arg %010h payload %016h %016h completed with status %02h, expected %02h",
                what,
                command.opcode,
                command.arg,
                command.payload[0],
                command.payload[1],
                packet.hdr.status,
                command.status
                ));
    end
  end
  if (verbose) tb_info($sformatf("%s: %0d commands done", what, total));
endtask

// ---------------------------------------------------------------------------
// Service process
// ---------------------------------------------------------------------------

// The simulator expands a task at every call site, so the harness tasks with
// long bodies run from this one process and the tests only post requests.
// Errors are queued and reported from one place for the same reason. A body
// run by the server must call other bodies directly, never post a request.
typedef enum int {
  LkServeCmds,
  LkServeWait,
  LkServeRegRead,
  LkServeRegWrite,
  LkServeRandom,
  LkServeInside,
  LkServeSpread,
  LkServeLoad,
  LkServeRawRead
} lk_serve_e;

lk_serve_e           lk_serve_op;
string               lk_serve_what;
longint              lk_serve_timeout;
logic        [ 11:0] lk_serve_addr;
logic        [ 31:0] lk_serve_data;
int unsigned         lk_serve_vrf;
int unsigned         lk_serve_vrf_span;
int unsigned         lk_serve_family;
int unsigned         lk_serve_count;
int unsigned         lk_serve_len;
bit          [127:0] lk_serve_prefix;
bit                  lk_serve_checked;
word_t               lk_serve_word;
gbl_status_e         lk_serve_status;
tb_lookup            lk_serve_items    [$];
int                  lk_serve_requests;
int                  lk_serve_done;
string               lk_error_q        [$];

initial begin : lk_server
  lk_serve_requests = 0;
  lk_serve_done = 0;
  forever begin
    wait (lk_serve_requests != lk_serve_done);
    case (lk_serve_op)
      LkServeCmds: lk_run_cmds_body(lk_serve_what);
      LkServeWait: wait_results(lk_serve_timeout);
      LkServeRegRead: reg_read(lk_serve_addr, lk_serve_data);
      LkServeRegWrite: reg_write(lk_serve_addr, lk_serve_data);
      LkServeRandom: lk_send_random_body();
      LkServeInside: lk_send_inside_body();
      LkServeLoad: lk_load_body(lk_serve_what);
      LkServeRawRead: raw_read(lk_serve_len, lk_serve_count, lk_serve_word, lk_serve_status);
      default: lk_send_spread_body(lk_serve_vrf, lk_serve_family[0], lk_serve_count, lk_serve_what);
    endcase
    lk_serve_done++;
  end
end

always @(posedge clk_i) begin : lk_error_drain
  if (lk_error_q.size() != 0) tb_error(lk_error_q.pop_front());
end

function automatic void lk_fail(string message);
  lk_error_q.push_back(message);
endfunction

function automatic void lk_check(bit condition, string message);
  if (!condition) lk_error_q.push_back(message);
endfunction

task automatic lk_serve(input lk_serve_e op);
  lk_serve_op = op;
  lk_serve_requests++;
  wait (lk_serve_done == lk_serve_requests);
endtask

task automatic lk_run_cmds(input string what);
  lk_serve_what = what;
  lk_serve(LkServeCmds);
endtask

task automatic lk_wait(input longint timeout = 20000);
  lk_serve_timeout = timeout;
  lk_serve(LkServeWait);
endtask

task automatic lk_reg_read(input logic [11:0] addr, output logic [31:0] data);
  lk_serve_addr = addr;
  lk_serve(LkServeRegRead);
  data = lk_serve_data;
endtask

task automatic lk_raw_read(input int unsigned table_id, input int unsigned row, output word_t word,
                           output gbl_status_e status);
  lk_serve_len   = table_id;
  lk_serve_count = row;
  lk_serve(LkServeRawRead);
  word   = lk_serve_word;
  status = lk_serve_status;
endtask

task automatic lk_reg_write(input logic [11:0] addr, input logic [31:0] data);
  lk_serve_addr = addr;
  lk_serve_data = data;
  lk_serve(LkServeRegWrite);
endtask

// Random keys: VRF base + k % span; family 0, 1, alternating (2) or in pairs (3).
// Unchecked keys are kept in lk_serve_items for the caller.
task automatic lk_send_random(input int unsigned vrf, input int unsigned vrf_span,
                              input int unsigned family, input int unsigned count,
                              input string label, input bit checked = 1'b1);
  lk_serve_vrf = vrf;
  lk_serve_vrf_span = vrf_span;
  lk_serve_family = family;
  lk_serve_count = count;
  lk_serve_what = label;
  lk_serve_checked = checked;
  lk_serve(LkServeRandom);
endtask

task automatic lk_send_inside(input int unsigned vrf, input bit family, input int unsigned len,
                              input bit [127:0] prefix, input int unsigned count,
                              input string label);
  lk_serve_vrf = vrf;
  lk_serve_family = family;
  lk_serve_len = len;
  lk_serve_prefix = prefix;
  lk_serve_count = count;
  lk_serve_what = label;
  lk_serve(LkServeInside);
endtask

task automatic lk_send_spread(input int unsigned vrf, input bit family, input int unsigned count,
                              input string label);
  lk_serve_vrf = vrf;
  lk_serve_family = family;
  lk_serve_count = count;
  lk_serve_what = label;
  lk_serve(LkServeSpread);
endtask

// A test that never produced the outcome it is about proves nothing
function automatic void lk_require(gbl_reason_e reason, int unsigned least, string what);
  lk_check(tb_reason_count[reason] >= least, $sformatf(
           "%s: %0d results with reason %0d, the test needs at least %0d",
           what,
           tb_reason_count[reason],
           reason,
           least
           ));
endfunction

function automatic void lk_require_backup(int unsigned least, string what);
  lk_check(tb_backup_count >= least, $sformatf(
           "%s: %0d results on a backup, the test needs at least %0d", what, tb_backup_count, least
           ));
endfunction

function automatic void lk_outcomes();
  $display(
      "OUTCOMES forward %0d drop %0d trap %0d backup %0d; by reason %0d %0d %0d %0d %0d %0d %0d %0d",
      tb_fwd_count, tb_drop_count, tb_trap_count, tb_backup_count, tb_reason_count[0],
      tb_reason_count[1], tb_reason_count[2], tb_reason_count[3], tb_reason_count[4],
      tb_reason_count[5], tb_reason_count[6], tb_reason_count[7]);
endfunction

task automatic lk_flush_errors();
  while (lk_error_q.size() != 0) @(posedge clk_i);
endtask

// ---------------------------------------------------------------------------
// Model, image and keys
// ---------------------------------------------------------------------------

// The trie by route commands, or by raw writes of an image for the parity
// tests, which need to know where every word is; groups and buckets by raw
// writes; next hops and seeds by their commands
bit lk_use_image;

function automatic void lk_setup();
  lk_model = new();
  // +LK_STRICT also checks the fields the specification leaves open
  lk_model.strict = $test$plusargs("LK_STRICT");
  lk_image = new(lk_model);
  lk_use_image = 1'b0;
  lk_cmd_done = 0;
  lk_cmd_status_count.delete();
  lk_cmd_statuses.delete();
  lk_live = '1;
  port_live_i = '1;
  lk_key_id = 0;
  if (!$value$plusargs("CASES=%s", lk_cases)) lk_cases = "dv/tests/cases";
endfunction

typedef struct {
  int unsigned vrf;
  bit          family;
  int unsigned len;
  bit [127:0]  addr;
  gbl_fwd_t    fwd;
} lk_route_t;

// Routes the table holds from earlier loads, by name
lk_route_t lk_loaded[string];

task automatic lk_load(input string what = "load");
  lk_serve_what = what;
  lk_serve(LkServeLoad);
endtask

// Route commands that make the table hold exactly the model's trie routes
function automatic void lk_queue_sync(ref int adds, ref int deletes, ref int modifies);
  gbl_ref_route_t routes[$];
  lk_route_t      wanted[string];
  lk_route_t      route;
  lk_route_t      add_q [$];
  string          name;
  int             roots [$];
  int             pick;
  adds = 0;
  deletes = 0;
  modifies = 0;
  lk_model.used_roots(roots);
  foreach (roots[r]) begin
    if (roots[r] / 2 >= int'(VrfCount)) continue;
    lk_model.trie_routes(VrfWidth'(roots[r] / 2), bit'(roots[r] % 2), routes);
    foreach (routes[i]) begin
      route.vrf = int'(routes[i].vrf);
      route.family = routes[i].family;
      route.len = routes[i].len;
      route.addr = routes[i].addr;
      route.fwd = routes[i].fwd;
      wanted[gbl_ref_model::route_name(routes[i].vrf, routes[i].family, routes[i].len,
                                       routes[i].addr)] = route;
    end
  end
  foreach (lk_loaded[loaded_name]) begin
    name = loaded_name;
    if (wanted.exists(name)) continue;
    route = lk_loaded[name];
    lk_queue_route(OpRouteDelete, route.vrf, route.family, route.len, route.addr, '0);
    deletes++;
  end
  foreach (wanted[wanted_name]) begin
    name  = wanted_name;
    route = wanted[name];
    if (!lk_loaded.exists(name)) add_q.push_back(route);
    else if (lk_loaded[name].fwd != route.fwd) begin
      lk_queue_route(OpRouteModify, route.vrf, route.family, route.len, route.addr, route.fwd);
      modifies++;
    end
  end
  // Random order, so arrays grow through several sizes as a real table's do
  while (add_q.size() != 0) begin
    pick  = $urandom_range(add_q.size() - 1);
    route = add_q[pick];
    add_q.delete(pick);
    lk_queue_route(OpRouteAdd, route.vrf, route.family, route.len, route.addr, route.fwd);
    adds++;
  end
  lk_loaded = wanted;
endfunction

task automatic lk_load_body(input string what);
  longint start;
  int     adds;
  int     deletes;
  int     modifies;
  start = cycle;
  lk_image.clear();
  adds = 0;
  deletes = 0;
  modifies = 0;
  if (lk_use_image) begin
    lk_image.build_trie();
    lk_image.emit_trie();
  end else begin
    lk_queue_sync(adds, deletes, modifies);
  end
  lk_image.emit_groups();
  if (lk_image.overflow != 0) lk_fail($sformatf("%s: image does not fit the build", what));
  foreach (lk_image.writes[i]) begin
    lk_queue_raw(lk_image.writes[i].table_id, lk_image.writes[i].row, lk_image.writes[i].word,
                 lk_image.writes[i].parity_mode);
  end
  foreach (lk_model.nexthop[index]) lk_queue_nexthop(index, lk_model.nexthop[index]);
  foreach (lk_model.seed[vrf]) lk_queue_seed(vrf, lk_model.seed[vrf]);
  if (lk_use_image)
    tb_info($sformatf(
            "%s: %0d table writes (%0d full nodes, %0d leaves, %0d result entries), %0d next hops, %0d seeds",
            what,
            lk_image.writes.size(),
            lk_image.full_nodes,
            lk_image.leaf_nodes,
            lk_image.next_entry,
            lk_model.nexthop.num(),
            lk_model.seed.num()
            ));
  else
    tb_info($sformatf(
            "%s: %0d route adds, %0d deletes, %0d modifies, %0d group table writes, %0d next hops, %0d seeds",
            what,
            adds,
            deletes,
            modifies,
            lk_image.writes.size(),
            lk_model.nexthop.num(),
            lk_model.seed.num()
            ));
  lk_run_cmds_body(what);
  tb_info($sformatf("%s: took %0d clocks", what, cycle - start));
endtask

function automatic gbl_fwd_t lk_fwd(gbl_fwd_type_e type_sel, int unsigned index);
  return tb_fwd(type_sel, index);
endfunction

function automatic gbl_nexthop_t lk_hop(int unsigned port, int unsigned rewrite, int unsigned mtu);
  return gbl_ref_stim::hop(port, rewrite, mtu);
endfunction

function automatic gbl_group_t lk_group(int unsigned log2_size, int unsigned bucket_base,
                                        int unsigned hash_sel, bit valid = 1'b1);
  return gbl_ref_stim::group(log2_size, bucket_base, hash_sel, valid);
endfunction

function automatic gbl_bucket_t lk_bucket(int unsigned primary, int backup = -1,
                                          int unsigned primary_slot = 0,
                                          int unsigned backup_slot = 1);
  return gbl_ref_stim::bucket(primary, backup, primary_slot, backup_slot);
endfunction

function automatic bit [127:0] lk_random_addr(bit family);
  return gbl_ref_stim::random_addr(family);
endfunction

function automatic bit [127:0] lk_inside(bit family, int unsigned len, bit [127:0] prefix);
  return gbl_ref_stim::within_prefix(family, len, prefix);
endfunction

function automatic bit [127:0] lk_diverge(bit family, int unsigned len, bit [127:0] prefix);
  return gbl_ref_stim::diverge(family, len, prefix);
endfunction

function automatic gbl_key_t lk_key(int unsigned vrf, bit family, bit [127:0] dst);
  return gbl_ref_stim::key(vrf, family, dst, KeyIdWidth'(lk_key_id++));
endfunction

function automatic tb_lookup lk_send(gbl_key_t key, string label = "");
  tb_lookup    item;
  gbl_result_t expected;
  expected = lk_model.predict(key, lk_live);
  item = key_send(key);
  item.mask = lk_model.last_care;
  item.add_expect(expected);
  item.label = label;
  return item;
endfunction

function automatic tb_lookup lk_send_unchecked(gbl_key_t key, string label = "");
  tb_lookup item;
  item = key_send(key);
  item.label = label;
  return item;
endfunction

// Liveness changes half a clock after an edge, so the next edge is the first to see it
task automatic lk_set_port(input int unsigned port, input bit live, output longint change_cycle);
  @(posedge clk_i);
  #1;
  lk_live[port] = live;
  port_live_i[port] = live;
  change_cycle = cycle;
endtask

// Change liveness with nothing in flight and let it settle before the next key
task automatic lk_set_port_quiet(input int unsigned port, input bit live);
  longint change_cycle;
  lk_wait();
  lk_set_port(port, live, change_cycle);
  repeat (24) @(posedge clk_i);
endtask

task automatic lk_set_ctrl(input bit miss_trap, input logic [7:0] miss_code);
  lk_reg_write(RegCtrl, {16'b0, miss_code, 7'b0, miss_trap});
  lk_model.miss_trap = miss_trap;
  lk_model.miss_code = miss_code;
endtask

// Keys spread over every trie route of the model, with random ones mixed in
task automatic lk_send_spread_body(input int unsigned vrf, input bit family,
                                   input int unsigned count, input string label);
  gbl_ref_route_t routes[$];
  gbl_ref_route_t route;
  lk_model.trie_routes(vrf, family, routes);
  for (int k = 0; k < int'(count); k++) begin
    if (routes.size() == 0 || $urandom_range(4) == 0) begin
      void'(lk_send(lk_key(vrf, family, lk_random_addr(family)), label));
    end else begin
      route = routes[$urandom_range(routes.size()-1)];
      void'(lk_send(lk_key(vrf, family, lk_inside(family, route.len, route.addr)), label));
    end
  end
endtask

task automatic lk_send_random_body();
  int unsigned family;
  lk_serve_items.delete();
  for (int k = 0; k < int'(lk_serve_count); k++) begin
    case (lk_serve_family)
      0, 1: family = lk_serve_family;
      2: family = k % 2;
      default: family = (k / 2) % 2;
    endcase
    if (lk_serve_checked) begin
      void'(lk_send(
          lk_key(
              lk_serve_vrf + k % lk_serve_vrf_span, family[0], lk_random_addr(family[0])
          ),
          lk_serve_what
      ));
    end else begin
      lk_serve_items.push_back(lk_send_unchecked(
                               lk_key(
                                   lk_serve_vrf + k % lk_serve_vrf_span,
                                   family[0],
                                   lk_random_addr(
                                       family[0])
                               ),
                               lk_serve_what
                               ));
    end
  end
endtask

task automatic lk_send_inside_body();
  for (int k = 0; k < int'(lk_serve_count); k++) begin
    void'(lk_send(
        lk_key(
            lk_serve_vrf,
            lk_serve_family[0],
            lk_inside(
                lk_serve_family[0], lk_serve_len, lk_serve_prefix)
        ),
        lk_serve_what
    ));
  end
endtask

// ---------------------------------------------------------------------------
// Files from the case generator
// ---------------------------------------------------------------------------

function automatic int lk_open(string name);
  int fd;
  fd = $fopen({lk_cases, "/", name}, "r");
  if (fd == 0) lk_fail($sformatf("cannot open %s/%s", lk_cases, name));
  return fd;
endfunction

// Forwarding of a generated route from its selector: mostly next hops and
// groups, a few drop and trap routes
function automatic gbl_fwd_t lk_fwd_from_select(int unsigned select);
  case (select % 16)
    0, 1, 2, 3, 4, 5, 15: return lk_fwd(FwdNexthop, 1 + (select >> 4) % 64);
    6, 7, 8, 9, 10: return lk_fwd(FwdUnderlay, 1 + (select >> 4) % 8);
    11, 12: return lk_fwd(FwdOverlay, 1 + (select >> 4) % 2);
    13: return tb_fwd_special(1'b0, 8'(select >> 8));
    default: return tb_fwd_special(1'b1, 8'(select >> 8));
  endcase
endfunction

task automatic lk_read_routes(input string name, input bit family, output int count);
  int                  fd;
  int                  fields;
  int unsigned         vrf;
  int unsigned         len;
  int unsigned         select;
  bit          [127:0] addr;
  string               line;
  count = 0;
  fd = lk_open(name);
  if (fd == 0) return;
  while ($fgets(
      line, fd
  )) begin
    if (line.len() < 2 || line[0] == "#") continue;
    fields = $sscanf(line, "%d %d %h %h", vrf, len, addr, select);
    if (fields != 4) begin
      lk_fail($sformatf("%s: unparsed line: %s", name, line));
      continue;
    end
    if (vrf >= VrfCount) continue;
    lk_model.add_route(vrf, family, len, addr, lk_fwd_from_select(select));
    count++;
  end
  $fclose(fd);
endtask

// Flow trace lines as keys; family filter 2 takes both
task automatic lk_read_flows(input int family_filter, ref gbl_key_t keys[$]);
  int                  fd;
  int                  fields;
  int unsigned         vrf;
  int unsigned         family;
  bit          [127:0] src;
  bit          [127:0] dst;
  int unsigned         protocol;
  int unsigned         src_port;
  int unsigned         dst_port;
  int unsigned         label;
  string               line;
  gbl_key_t            key;
  fd = lk_open("flows.txt");
  if (fd == 0) return;
  while ($fgets(
      line, fd
  )) begin
    if (line.len() < 2 || line[0] == "#") continue;
    fields = $sscanf(line, "%d %d %h %h %h %h %h %h", vrf, family, src, dst, protocol, src_port,
                     dst_port, label);
    if (fields != 8) begin
      lk_fail($sformatf("flows.txt: unparsed line: %s", line));
      continue;
    end
    if (family_filter != 2 && int'(family) != family_filter) continue;
    key = '0;
    key.vrf = 10'(vrf);
    key.family = family[0];
    key.src_addr = src;
    key.dst_addr = dst;
    key.protocol = 8'(protocol);
    key.src_port = 16'(src_port);
    key.dst_port = 16'(dst_port);
    key.flow_label = 20'(label);
    key.ingress_port = 8'($urandom);
    keys.push_back(key);
  end
  $fclose(fd);
endtask

// ---------------------------------------------------------------------------
// Shared set-ups
// ---------------------------------------------------------------------------

function automatic void lk_model_groups();
  gbl_ref_stim::standard_groups(lk_model);
endfunction

// A few ports down, so some flows take the backup or trap
function automatic void lk_some_ports_down();
  for (int p = 3; p < PortCount; p += 11) begin
    lk_live[p] = 1'b0;
    port_live_i[p] = 1'b0;
  end
endfunction

// Groups 1 to 4 of 4,096 buckets, one for each hash select, sharing buckets
// 0 to 4095; bucket b names next hop b, so a result's nexthop is its bucket offset
localparam int unsigned LkHashLog2 = 12;

function automatic void lk_model_hash_groups();
  gbl_ref_stim::hash_groups(lk_model, LkHashLog2);
endfunction

function automatic void lk_hash_vrf(int unsigned vrf, int unsigned sel, gbl_seed_t seed_value);
  lk_model.seed[vrf] = seed_value;
  lk_model.add_route(vrf, FamilyV4, 0, '0, lk_fwd(FwdUnderlay, 1 + sel));
  lk_model.add_route(vrf, FamilyV6, 0, '0, lk_fwd(FwdUnderlay, 1 + sel));
endfunction

function automatic gbl_seed_t lk_seed(bit symmetric, logic [15:0] crc16_seed,
                                      logic [31:0] crc32_seed);
  return gbl_ref_stim::seed(symmetric, crc16_seed, crc32_seed);
endfunction

// ---------------------------------------------------------------------------
// One route and one group
// ---------------------------------------------------------------------------

task automatic lk_test_default_nexthop();
  lk_setup();
  lk_model.nexthop[5] = lk_hop(3, 20'h12345, 7);
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 5));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdNexthop, 5));
  lk_load();
  lk_send_random(0, 1, 2, 200, "default route");
  // Another VRF has no route at all
  lk_send_random(1, 1, 2, 20, "miss in empty VRF");
  lk_wait();
  lk_require(RsnNone, 150, "default route");
  lk_require(RsnNoRoute, 15, "empty VRF");
endtask

task automatic lk_test_one_group();
  lk_setup();
  for (int n = 10; n < 13; n++) lk_model.nexthop[n] = lk_hop(n - 9, 20'h00100 + n, n % 16);
  for (int n = 20; n < 22; n++) lk_model.nexthop[n] = lk_hop(n - 16, 20'h00200 + n, n % 16);
  lk_model.und_group[7] = lk_group(4, 32, 0);
  for (int b = 0; b < 16; b++) lk_model.und_bucket[32+b] = lk_bucket(10 + b % 3, 20 + b % 2);
  lk_model.add_route(0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdUnderlay, 7));
  lk_model.add_route(0, FamilyV6, 32, 128'h2001_0DB8 << 96, lk_fwd(FwdUnderlay, 7));
  lk_load();
  lk_send_inside(0, FamilyV4, 8, 128'h0A00_0000, 150, "group v4");
  lk_send_inside(0, FamilyV6, 32, 128'h2001_0DB8 << 96, 150, "group v6");
  lk_send_random(0, 1, 2, 20, "random");
  lk_wait();
  lk_require(RsnNone, 250, "one group");
endtask

// ---------------------------------------------------------------------------
// Forwarding kinds
// ---------------------------------------------------------------------------

task automatic lk_test_nexthop();
  lk_setup();
  for (int n = 0; n < 32; n++) begin
    lk_model.nexthop[n*37+1] = lk_hop((n * 7) % PortCount, $urandom, $urandom);
    lk_model.add_route(0, FamilyV4, 8 + n % 17, lk_random_addr(FamilyV4), lk_fwd(
                       FwdNexthop, n * 37 + 1));
    lk_model.add_route(0, FamilyV6, 16 + n, lk_random_addr(FamilyV6), lk_fwd(FwdNexthop, n * 37 + 1
                       ));
  end
  // The last next hop and the highest index, with their ports down: a direct route ignores liveness
  lk_model.nexthop[NexthopCount-1] = lk_hop(PortCount - 1, 20'hFFFFF, 15);
  lk_model.add_route(0, FamilyV4, 4, 128'hF000_0000, lk_fwd(FwdNexthop, NexthopCount - 1));
  lk_model.add_route(0, FamilyV6, 4, 128'hF << 124, lk_fwd(FwdNexthop, NexthopCount - 1));
  lk_load();
  lk_set_port_quiet(PortCount - 1, 1'b0);
  lk_set_port_quiet(7, 1'b0);
  lk_send_spread(0, FamilyV4, 300, "next hop v4");
  lk_send_spread(0, FamilyV6, 300, "next hop v6");
  lk_wait();
  lk_require(RsnNone, 400, "next hops");
endtask

task automatic lk_test_underlay();
  lk_setup();
  lk_model_groups();
  for (int g = 1; g <= 8; g++) begin
    lk_model.add_route(0, FamilyV4, 10 + g, lk_random_addr(FamilyV4), lk_fwd(FwdUnderlay, g));
    lk_model.add_route(0, FamilyV6, 20 + 4 * g, lk_random_addr(FamilyV6), lk_fwd(FwdUnderlay, g));
  end
  // A port number past the build's port count counts as down
  if (PortCount < 256) lk_model.nexthop[64] = lk_hop(PortCount + 1, 20'h55555, 3);
  lk_load();
  lk_send_spread(0, FamilyV4, 300, "underlay v4, all up");
  lk_send_spread(0, FamilyV6, 300, "underlay v6, all up");
  lk_wait();
  lk_some_ports_down();
  repeat (24) @(posedge clk_i);
  lk_send_spread(0, FamilyV4, 300, "underlay v4, some down");
  lk_send_spread(0, FamilyV6, 300, "underlay v6, some down");
  lk_wait();
  lk_require(RsnNone, 600, "underlay");
  lk_require_backup(20, "underlay");
endtask

task automatic lk_test_overlay();
  lk_setup();
  lk_model_groups();
  for (int g = 1; g <= 2; g++) begin
    lk_model.add_route(0, FamilyV4, 12 + g, lk_random_addr(FamilyV4), lk_fwd(FwdOverlay, g));
    lk_model.add_route(0, FamilyV6, 40 + g, lk_random_addr(FamilyV6), lk_fwd(FwdOverlay, g));
  end
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdOverlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdOverlay, 2));
  lk_load();
  lk_send_spread(0, FamilyV4, 300, "overlay v4");
  lk_send_spread(0, FamilyV6, 300, "overlay v6");
  lk_wait();
  lk_some_ports_down();
  repeat (24) @(posedge clk_i);
  lk_send_spread(0, FamilyV4, 200, "overlay v4, some down");
  lk_send_spread(0, FamilyV6, 200, "overlay v6, some down");
  lk_wait();
  lk_require(RsnNone, 500, "overlay");
  lk_require_backup(10, "overlay");
endtask

task automatic lk_test_drop_trap();
  bit [127:0] addr;
  lk_setup();
  lk_model.nexthop[9] = lk_hop(9, 20'h99999, 9);
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 9));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdNexthop, 9));
  for (int n = 0; n < 24; n++) begin
    for (int f = 0; f < 2; f++) begin
      addr = lk_random_addr(f);
      // Codes 0 and 255 and the unused index bits set
      lk_model.add_route(0, f, 6 + n % 20, addr, tb_fwd_special(
                         n % 2, (n == 0) ? 8'h00 : (n == 1) ? 8'hFF : 8'($urandom)));
      // A forwarded route nested under a drop or trap, and one above it
      lk_model.add_route(0, f, 10 + n % 20, addr, lk_fwd(FwdNexthop, 9));
      lk_model.add_route(0, f, 3 + n / 8, addr, tb_fwd_special(~n[0], 8'(n)));
    end
  end
  lk_load();
  lk_send_spread(0, FamilyV4, 300, "drop and trap v4");
  lk_send_spread(0, FamilyV6, 300, "drop and trap v6");
  lk_wait();
  lk_require(RsnRoute, 150, "drop and trap");
  lk_check(tb_drop_count > 50 && tb_trap_count > 50, "drop and trap: both actions needed");
endtask

// Index bits 14:8 of a special entry mean nothing to a lookup. A route add
// rejects them with status range, so the entries are planted by raw writes.
task automatic lk_test_special_bits();
  lk_setup();
  lk_use_image = 1'b1;
  lk_model.add_route(1, FamilyV4, 16, 128'hC0A8_0000, lk_fwd(FwdSpecial, 16'h7F5A));
  lk_model.add_route(1, FamilyV4, 17, 128'hC0A8_8000, lk_fwd(FwdSpecial, 16'hFFA5));
  lk_load();
  lk_send_spread(1, FamilyV4, 80, "special index bits");
  lk_wait();
  lk_require(RsnRoute, 40, "special index bits");
  lk_check(tb_drop_count > 10 && tb_trap_count > 10, "special index bits: both actions needed");
endtask

// ---------------------------------------------------------------------------
// Miss, invalid groups and indices, bad VRF
// ---------------------------------------------------------------------------

task automatic lk_test_miss();
  lk_setup();
  lk_model.nexthop[2] = lk_hop(2, 20'h22222, 2);
  lk_model.add_route(0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 2));
  lk_model.add_route(0, FamilyV6, 16, 128'h2001 << 112, lk_fwd(FwdNexthop, 2));
  lk_load();

  // Reset value of CTRL: drop with code 0
  lk_send_random(0, 1, 2, 100, "miss drop, reset code");
  lk_send_spread(0, FamilyV4, 20, "hits, reset code");
  lk_wait();

  lk_set_ctrl(1'b0, 8'h5A);
  lk_send_random(0, 1, 2, 100, "miss drop, code 5a");
  lk_send_spread(0, FamilyV6, 20, "hits, code 5a");
  lk_send_spread(3, FamilyV4, 20, "miss drop, empty VRF");
  lk_wait();

  lk_set_ctrl(1'b1, 8'hA5);
  lk_send_random(0, 1, 2, 100, "miss trap, code a5");
  lk_send_spread(0, FamilyV4, 20, "hits, code a5");
  lk_send_spread(3, FamilyV6, 20, "miss trap, empty VRF");
  lk_wait();

  lk_set_ctrl(1'b1, 8'hFF);
  lk_send_random(0, 1, 2, 30, "miss trap, code ff");
  lk_wait();
  lk_require(RsnNoRoute, 300, "miss");
  lk_check(tb_drop_count > 100 && tb_trap_count > 100, "miss: both actions needed");
endtask

task automatic lk_test_group_invalid();
  gbl_group_t group;
  lk_setup();
  lk_model.nexthop[1] = lk_hop(1, 20'h11111, 1);
  for (int b = 0; b < 64; b++) lk_model.und_bucket[b] = lk_bucket(1);
  for (int b = 0; b < 64; b++) lk_model.ovl_bucket[b] = lk_bucket(6);

  // Valid control group, then entries the specification calls invalid
  lk_model.und_group[6] = lk_group(4, 0, 0);
  group = lk_group(4, 0, 0, 1'b0);
  lk_model.und_group[1] = group;
  lk_model.und_group[2] = lk_group(GroupLog2Min - 1, 0, 1);
  lk_model.und_group[3] = lk_group(GroupLog2Max + 1, 0, 2);
  lk_model.und_group[4] = lk_group(0, 0, 3);
  // Group 5 is never written: the all-zero word is not valid
  lk_model.ovl_group[1] = lk_group(4, 0, 0, 1'b0);
  lk_model.ovl_group[2] = lk_group(GroupLog2Max + 3, 0, 0);
  lk_model.ovl_group[3] = lk_group(5, 32, 1);
  for (int b = 32; b < 64; b++) lk_model.ovl_bucket[b] = lk_bucket(1 + b % 5, 6);

  for (int g = 1; g <= 6; g++) begin
    lk_model.add_route(0, FamilyV4, 16, 128'h0A00_0000 + (g << 16), lk_fwd(FwdUnderlay, g));
    lk_model.add_route(0, FamilyV6, 48, (128'h2001_0DB8_0000 + g) << 80, lk_fwd(FwdUnderlay, g));
  end
  for (int g = 1; g <= 4; g++) begin
    lk_model.add_route(0, FamilyV4, 16, 128'h1400_0000 + (g << 16), lk_fwd(FwdOverlay, g));
    lk_model.add_route(0, FamilyV6, 48, (128'h2001_0DB9_0000 + g) << 80, lk_fwd(FwdOverlay, g));
  end
  lk_load();
  lk_send_spread(0, FamilyV4, 300, "group invalid v4");
  lk_send_spread(0, FamilyV6, 300, "group invalid v6");
  lk_wait();
  lk_require(RsnGroupInval, 200, "group invalid");
  lk_require(RsnNone, 10, "group invalid control");
endtask

// Every group of both levels at the smallest size, all at once. The last
// overlay group ends at the last overlay bucket.
task automatic lk_test_all_groups();
  int unsigned sample_step;
  lk_setup();
  sample_step = UnderlayGroups / 8;
  for (int n = 0; n < 4; n++) lk_model.nexthop[100+n] = lk_hop(n + 1, 20'h00300 + n, n);
  for (int g = 0; g < UnderlayGroups; g++) begin
    lk_model.und_group[g] = lk_group(GroupLog2Min, g << GroupLog2Min, 0);
  end
  for (int g = 0; g < OverlayGroups; g++) begin
    lk_model.ovl_group[g] = lk_group(GroupLog2Min, g << GroupLog2Min, 1);
  end

  // Buckets and routes for a spread of groups and the last one of each level
  for (int g = sample_step - 1; g < UnderlayGroups; g += sample_step) begin
    for (int b = 0; b < (1 << GroupLog2Min); b++) begin
      lk_model.und_bucket[(g<<GroupLog2Min)+b] = lk_bucket(100 + b % 4, 100 + (b + 1) % 4);
    end
    lk_model.add_route(0, FamilyV4, 20, 128'h0A00_0000 + (g << 12), lk_fwd(FwdUnderlay, g));
  end
  for (int b = 0; b < (1 << GroupLog2Min); b++) begin
    lk_model.ovl_bucket[((OverlayGroups-1)<<GroupLog2Min)+b] =
        lk_bucket(UnderlayGroups - 1, sample_step - 1);
  end
  lk_model.add_route(0, FamilyV6, 32, 128'h2001_0DB9 << 96, lk_fwd(FwdOverlay, OverlayGroups - 1));
  lk_load();

  for (int g = sample_step - 1; g < UnderlayGroups; g += sample_step) begin
    lk_send_inside(0, FamilyV4, 20, 128'h0A00_0000 + (g << 12), 20, "underlay group");
  end
  lk_send_inside(0, FamilyV6, 32, 128'h2001_0DB9 << 96, 50, "last overlay group");
  lk_wait();
  lk_require(RsnNone, 200, "all groups");
endtask

task automatic lk_test_group_range();
  lk_setup();
  lk_model.nexthop[1]   = lk_hop(1, 20'h11111, 1);
  lk_model.und_group[1] = lk_group(4, 0, 0);
  for (int b = 0; b < 16; b++) lk_model.und_bucket[b] = lk_bucket(1);

  // Group indices past the tables
  lk_model.add_route(0, FamilyV4, 16, 128'h0A01_0000, lk_fwd(FwdUnderlay, UnderlayGroups));
  lk_model.add_route(0, FamilyV4, 16, 128'h0A02_0000, lk_fwd(FwdUnderlay, 16'hFFFF));
  lk_model.add_route(0, FamilyV4, 16, 128'h0A03_0000, lk_fwd(FwdOverlay, OverlayGroups));
  lk_model.add_route(0, FamilyV6, 32, 128'h2001_0001 << 96, lk_fwd(FwdUnderlay, UnderlayGroups + 7
                     ));
  lk_model.add_route(0, FamilyV6, 32, 128'h2001_0002 << 96, lk_fwd(FwdOverlay, 16'hFFFF));

  // Overlay bucket naming an underlay group past the table
  lk_model.ovl_group[1] = lk_group(4, 0, 2);
  for (int b = 0; b < 16; b++) lk_model.ovl_bucket[b] = lk_bucket((b % 2) ? 1 : UnderlayGroups + b);
  lk_model.add_route(0, FamilyV4, 16, 128'h0A04_0000, lk_fwd(FwdOverlay, 1));

  // Buckets past the end of each bucket memory
  lk_model.und_group[2] = lk_group(4, UnderlayBuckets - 4, 1);
  for (int b = UnderlayBuckets - 4; b < UnderlayBuckets; b++) lk_model.und_bucket[b] = lk_bucket(1);
  lk_model.add_route(0, FamilyV4, 16, 128'h0A05_0000, lk_fwd(FwdUnderlay, 2));
  lk_model.ovl_group[2] = lk_group(4, OverlayBuckets - 8, 0);
  for (int b = OverlayBuckets - 8; b < OverlayBuckets; b++) lk_model.ovl_bucket[b] = lk_bucket(1);
  lk_model.add_route(0, FamilyV6, 32, 128'h2001_0003 << 96, lk_fwd(FwdOverlay, 2));

  // Next-hop indices past the table, which only the small build can express
  if (NexthopCount < 65536) begin
    lk_model.add_route(0, FamilyV4, 16, 128'h0A06_0000, lk_fwd(FwdNexthop, NexthopCount));
    lk_model.add_route(0, FamilyV6, 32, 128'h2001_0004 << 96, lk_fwd(FwdNexthop, 16'hFFFF));
    lk_model.und_group[3] = lk_group(4, 16, 3);
    for (int b = 16; b < 32; b++)
    lk_model.und_bucket[b] = lk_bucket((b % 2) ? 1 : NexthopCount + b);
    lk_model.add_route(0, FamilyV4, 16, 128'h0A07_0000, lk_fwd(FwdUnderlay, 3));
  end else begin
    tb_info(
        "next-hop index out of range: not expressible in this build (16-bit index, 65,536 next hops)");
  end
  lk_load();
  lk_send_spread(0, FamilyV4, 300, "index range v4");
  lk_send_spread(0, FamilyV6, 200, "index range v6");
  lk_wait();
  lk_require(RsnBadIndex, 60, "index range");
  lk_require(RsnNone, 5, "index range control");
endtask

task automatic lk_test_bad_vrf();
  lk_setup();
  if (VrfCount >= 1024) begin
    lk_fail("bad VRF needs a build with fewer than 1,024 VRFs; run this test on the small build");
    return;
  end
  lk_model.nexthop[1] = lk_hop(1, 20'h11111, 1);
  lk_model.add_route(VrfCount - 1, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1));
  lk_model.add_route(VrfCount - 1, FamilyV6, 0, '0, lk_fwd(FwdNexthop, 1));
  lk_load();
  lk_send_random(VrfCount - 1, 1, 2, 60, "last VRF");
  lk_send_random(VrfCount, 1024 - VrfCount, 3, 2 * (1024 - VrfCount), "bad VRF");
  lk_wait();
  lk_require(RsnBadVrf, 1000, "bad VRF");
  lk_require(RsnNone, 50, "last VRF");
endtask

// ---------------------------------------------------------------------------
// Prefix lengths
// ---------------------------------------------------------------------------

// VRF 0 holds every listed length nested on one address; from VRF 1 on, each
// length sits alone below the root, two to a VRF with different first bits
task automatic lk_lengths(input int lengths_v4[$], input int lengths_v6[$]);
  bit          [127:0] chain      [2];
  bit          [127:0] addr;
  int unsigned         next_index;
  int unsigned         vrf;
  int                  lengths    [$];
  int                  width;

  lk_setup();
  chain[0]   = 128'hC6A7_5B3D;
  chain[1]   = 128'h2A03_5F1C_9B74_E2D8_0F1E_2D3C_4B5A_6978;
  next_index = 1;
  for (int f = 0; f < 2; f++) begin
    if (f == 0) lengths = lengths_v4;
    else lengths = lengths_v6;
    width = (f == 0) ? 32 : 128;
    foreach (lengths[i]) begin
      lk_model.add_route(0, f, lengths[i], chain[f], lk_fwd(FwdNexthop, next_index++));
    end
    vrf = 1;
    foreach (lengths[i]) begin
      if (lengths[i] == 0) continue;
      addr = lk_random_addr(f);
      addr[width-1] = i % 2;
      lk_model.add_route(vrf, f, lengths[i], addr, lk_fwd(FwdNexthop, next_index++));
      if (i % 2) vrf++;
    end
  end
  for (int n = 1; n < 8; n++) lk_model.nexthop[n] = lk_hop(n, 20'h01000 * n, n);
  lk_load("lengths");

  for (int f = 0; f < 2; f++) begin
    if (f == 0) lengths = lengths_v4;
    else lengths = lengths_v6;
    foreach (lengths[i]) begin
      void'(lk_send(
          lk_key(
              0, f, lk_diverge(f, lengths[i], chain[f])
          ),
          $sformatf(
              "chain /%0d split", lengths[i])
      ));
      void'(lk_send(
          lk_key(
              0, f, lk_inside(f, lengths[i], chain[f])
          ),
          $sformatf(
              "chain /%0d inside", lengths[i])
      ));
      void'(lk_send(
          lk_key(
              0, f, lk_diverge(f, lengths[i] - 1, chain[f])
          ),
          $sformatf(
              "chain /%0d before", lengths[i])
      ));
    end
    void'(lk_send(lk_key(0, f, chain[f]), "chain full address"));
  end
  for (int v = 1; v < VrfCount && v < 40; v++) begin
    for (int f = 0; f < 2; f++) lk_send_spread(v, f, 12, $sformatf("alone, VRF %0d", v));
  end
  lk_wait();

  // Full-length and boundary routes nested in a populated subtree; the next
  // hops stay as written above
  lk_setup();
  for (int n = 1; n < 8; n++) lk_model.nexthop[n] = lk_hop(n, 20'h01000 * n, n);
  next_index = 1;
  for (int f = 0; f < 2; f++) begin
    if (f == 0) lengths = lengths_v4;
    else lengths = lengths_v6;
    for (int k = 0; k < 40; k++) begin
      addr = lk_inside(f, 12, chain[f]);
      foreach (lengths[i]) begin
        if ($urandom_range(2) == 0)
          lk_model.add_route(2, f, lengths[i], addr, lk_fwd(FwdNexthop, next_index++));
      end
    end
  end
  lk_load("lengths in a subtree");
  lk_send_spread(2, FamilyV4, 400, "subtree v4");
  lk_send_spread(2, FamilyV6, 400, "subtree v6");
  lk_wait();
  lk_require(RsnNone, 200, "lengths");
  lk_require(RsnNoRoute, 20, "lengths");
endtask

function automatic void lk_every_length(ref int v4[$], ref int v6[$]);
  for (int len = 0; len <= int'(V4AddrWidth); len++) v4.push_back(len);
  for (int len = 0; len <= int'(V6AddrWidth); len++) v6.push_back(len);
endfunction

// Lengths where the key bits end on a node boundary, and their neighbours
function automatic void lk_node_boundary(ref int v4[$], ref int v6[$]);
  for (int bits = Stride; bits <= int'(V4Pad + V4AddrWidth); bits += Stride) begin
    for (int len = bits - int'(V4Pad) - 1; len <= bits - int'(V4Pad) + 1; len++) begin
      if (len >= 0 && len <= int'(V4AddrWidth)) v4.push_back(len);
    end
  end
  for (int bits = Stride; bits <= int'(V6Pad + V6AddrWidth); bits += Stride) begin
    for (int len = bits - int'(V6Pad) - 1; len <= bits - int'(V6Pad) + 1; len++) begin
      if (len >= 0 && len <= int'(V6AddrWidth)) v6.push_back(len);
    end
  end
  v4.push_back(0);
  v6.push_back(0);
endfunction

function automatic void lk_stride_multiple(ref int v4[$], ref int v6[$]);
  for (int len = Stride; len <= int'(V4AddrWidth); len += Stride) begin
    v4.push_back(len - 1);
    v4.push_back(len);
    if (len < int'(V4AddrWidth)) v4.push_back(len + 1);
  end
  for (int len = Stride; len <= int'(V6AddrWidth); len += Stride) begin
    v6.push_back(len - 1);
    v6.push_back(len);
    if (len < int'(V6AddrWidth)) v6.push_back(len + 1);
  end
  v4.push_back(0);
  v6.push_back(0);
endfunction

// ---------------------------------------------------------------------------
// Generated tables at full rate
// ---------------------------------------------------------------------------

task automatic lk_random_tables(input int family_filter);
  int              routes_v4;
  int              routes_v6;
  gbl_key_t        keys         [$];
  real             rate;
  real             bits;
  int              repeat_count;
  logic     [31:0] perr_count;

  lk_setup();
  lk_model_groups();
  routes_v4 = 0;
  routes_v6 = 0;
  for (int v = 0; v < 4; v++) lk_model.seed[v] = lk_seed(v[0], 16'($urandom), $urandom);
  if (family_filter != 1) lk_read_routes("routes_v4.txt", FamilyV4, routes_v4);
  if (family_filter != 0) lk_read_routes("routes_v6.txt", FamilyV6, routes_v6);
  lk_load("generated tables");
  bits = lk_image.bits_per_prefix(routes_v4 + routes_v6);
  tb_info($sformatf(
          "generated tables: %0d IPv4 and %0d IPv6 routes, %0.1f bits per prefix in this image",
          routes_v4,
          routes_v6,
          bits
          ));
  lk_some_ports_down();
  repeat (24) @(posedge clk_i);

  lk_read_flows(family_filter, keys);
  if (!$value$plusargs("REPEAT=%d", repeat_count)) repeat_count = 1;
  for (int r = 0; r < repeat_count; r++) begin
    foreach (keys[k]) begin
      keys[k].key_id = 16'(lk_key_id++);
      void'(lk_send(keys[k], $sformatf("flow %0d", k)));
    end
  end
  if (key_gap_pct == 0 && res_ready_pct == 100) measure_rate("generated tables", 1600, rate);
  lk_wait(200000);
  lk_require(RsnNone, 500, "generated tables");
  lk_require(RsnRoute, 20, "generated tables");
  lk_require_backup(5, "generated tables");
  // Every word was written with good parity, so neither lookups nor the scrubber may report one
  lk_reg_read(RegPerrCount, perr_count);
  lk_check(perr_count == 0, $sformatf(
           "generated tables: PERR_COUNT is %0d with no bad word written", perr_count));
endtask


// ---------------------------------------------------------------------------
// Liveness and failover
// ---------------------------------------------------------------------------

localparam int unsigned LkFailoverTarget = 16;
localparam int unsigned LkPortPrimary = 5;
localparam int unsigned LkPortBackup = 6;

// Every bucket of group 1 has next hop 1 (port 5) as primary and 2 (port 6) as backup
task automatic lk_failover_setup();
  lk_setup();
  lk_model.nexthop[1]   = lk_hop(LkPortPrimary, 20'hAAAAA, 1);
  lk_model.nexthop[2]   = lk_hop(LkPortBackup, 20'hBBBBB, 2);
  lk_model.und_group[1] = lk_group(4, 0, 0);
  for (int b = 0; b < 16; b++) lk_model.und_bucket[b] = lk_bucket(1, 2);
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdUnderlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdUnderlay, 1));
  lk_load("failover");
endtask

// Results of items first..last against the fall at edge fall_edge: before it
// the old choice, from fall_edge + 16 on the new one, either in between
task automatic lk_check_failover(
    input tb_lookup items[$], input longint fall_edge, input bit [PortCount-1:0] live_before,
    input bit [PortCount-1:0] live_after, input string label, input bit enforce = 1'b1);
  gbl_result_t old_choice;
  gbl_result_t new_choice;
  gbl_result_t care;
  longint      first_reflect;
  int          late;
  int          mismatches;
  bit          is_new;
  bit          is_old;
  string       got;
  string       old_text;
  string       new_text;
  first_reflect = -1;
  late = 0;
  mismatches = 0;
  foreach (items[i]) begin
    old_choice = lk_model.predict(items[i].key, live_before);
    care = lk_model.last_care;
    new_choice = lk_model.predict(items[i].key, live_after);
    care &= lk_model.last_care;
    if (items[i].offer_cycle < 0) begin
      lk_fail($sformatf("%s: key %0d never offered", label, items[i].seq));
      continue;
    end
    is_new = ref_result_match(items[i].result, new_choice, care);
    is_old = ref_result_match(items[i].result, old_choice, care);
    got = ref_result_str(items[i].result);
    if (is_new && !is_old) begin
      if (first_reflect < 0 || items[i].offer_cycle < first_reflect)
        first_reflect = items[i].offer_cycle;
      if (items[i].offer_cycle < fall_edge) begin
        lk_fail($sformatf(
                "%s: result offered at %0d, before the fall at %0d, already reflects it: %s",
                label,
                items[i].offer_cycle,
                fall_edge,
                got
                ));
      end
    end else if (is_old) begin
      if (enforce && items[i].offer_cycle >= fall_edge + LkFailoverTarget) begin
        late++;
        if (late <= 5)
          lk_fail($sformatf(
                  "%s: result first offered %0d clocks after the fall still uses the old choice: %s",
                  label,
                  items[i].offer_cycle - fall_edge,
                  got
                  ));
      end
    end else begin
      mismatches++;
      if (mismatches <= 5) begin
        old_text = ref_result_str(old_choice);
        new_text = ref_result_str(new_choice);
        lk_fail($sformatf(
                "%s: result matches neither choice: got %s, old %s, new %s",
                label,
                got,
                old_text,
                new_text
                ));
      end
    end
  end
  if (late > 5)
    lk_fail($sformatf("%s: %0d results in all kept the old choice too late", label, late));
  if (first_reflect < 0) begin
    lk_fail($sformatf("%s: no result reflects the liveness fall", label));
  end else begin
    $display(
        "FAILOVER %s: %0d clocks from the liveness change to the first result offered that reflects it (target at most %0d for a fall)",
        label, first_reflect - fall_edge, LkFailoverTarget);
  end
endtask

// Keys stream at full rate while the primary's port falls
task automatic lk_failover_stream(input string label);
  tb_lookup                 items       [$];
  bit       [PortCount-1:0] live_before;
  longint                   fall_edge;
  longint                   start;
  longint                   first_done;
  lk_failover_setup();
  live_before = lk_live;
  lk_send_random(0, 1, 2, 1500, label, 1'b0);
  items = lk_serve_items;
  start = cycle;
  first_done = results_done;
  while (results_done < first_done + 300 && cycle - start < 100000) @(posedge clk_i);
  repeat ($urandom_range(15)) @(posedge clk_i);
  lk_set_port(LkPortPrimary, 1'b0, fall_edge);
  tb_info($sformatf("%s: port %0d falls at edge %0d", label, LkPortPrimary, fall_edge));
  lk_wait(200000);
  lk_check_failover(items, fall_edge, live_before, lk_live, label);

  // And back up again: the specification sets no time for a rise, so only the
  // old-or-new rule is checked
  items.delete();
  live_before = lk_live;
  lk_send_random(0, 1, 2, 600, label, 1'b0);
  items = lk_serve_items;
  start = cycle;
  while (key_q.size() > 400 && cycle - start < 100000) @(posedge clk_i);
  lk_set_port(LkPortPrimary, 1'b1, fall_edge);
  lk_wait(200000);
  lk_check_failover(items, fall_edge, live_before, lk_live, {label, ", port back up"}, 1'b0);
  lk_require_backup(100, label);
endtask

task automatic lk_test_failover();
  lk_failover_stream("failover");
endtask

// With a full result FIFO: the head was offered before the fall and keeps its
// choice, everything behind it is first offered long after
task automatic lk_test_failover_full_fifo();
  tb_lookup                 items       [$];
  bit       [PortCount-1:0] live_before;
  longint                   fall_edge;
  longint                   start;
  lk_failover_setup();
  live_before = lk_live;
  res_hold = 1'b1;
  lk_send_random(0, 1, 2, 200, "full FIFO", 1'b0);
  items = lk_serve_items;
  start = cycle;
  while (flight_q.size() < int'(ResultCredits) && cycle - start < 10000) @(posedge clk_i);
  repeat (SpecLatency + 40) @(posedge clk_i);
  lk_check(flight_q.size() == int'(ResultCredits), $sformatf(
           "full FIFO: %0d lookups held, expected %0d", flight_q.size(), ResultCredits));
  lk_check(res_valid_o === 1'b1, "full FIFO: no result offered while held");
  lk_check(keys_accepted == ResultCredits, $sformatf(
           "full FIFO: %0d keys accepted with no result taken", keys_accepted));
  lk_set_port(LkPortPrimary, 1'b0, fall_edge);
  repeat (100) @(posedge clk_i);
  res_hold = 1'b0;
  lk_wait(200000);
  lk_check_failover(items, fall_edge, live_before, lk_live, "full FIFO");
  // The head was offered before the fall, so it must keep the primary
  if (items[0].offer_cycle < fall_edge) begin
    lk_check(items[0].result.nexthop == 1 && items[0].result.backup == 1'b0, $sformatf(
             "full FIFO: the held head changed its choice: %s", ref_result_str(items[0].result)));
  end else begin
    lk_fail("full FIFO: the head was not offered before the fall");
  end
  lk_require_backup(100, "full FIFO");
endtask

// Primary and backup ports flap with random hold times while keys stream.
// Every result must be one of the choices the ports allow, and a port that has
// been down for 16 clocks or more when a result is first offered must count as down.
longint lk_flap_cycle[2][$];
bit     lk_flap_value[2][$];
bit     lk_flap_run;

task automatic lk_flapper(input int unsigned which, input int unsigned port);
  longint change_cycle;
  bit     value;
  value = 1'b1;
  while (lk_flap_run) begin
    repeat ($urandom_range(40, 1)) @(posedge clk_i);
    if (!lk_flap_run) break;
    value = ~value;
    lk_set_port(port, value, change_cycle);
    lk_flap_cycle[which].push_back(change_cycle);
    lk_flap_value[which].push_back(value);
  end
endtask

// State of a flapping port at an edge and the edge of its last change
function automatic bit lk_flap_state(int unsigned which, longint at, output longint since);
  bit value;
  value = 1'b1;
  since = -1000000;
  for (int i = 0; i < lk_flap_cycle[which].size(); i++) begin
    if (lk_flap_cycle[which][i] > at) break;
    value = lk_flap_value[which][i];
    since = lk_flap_cycle[which][i];
  end
  return value;
endfunction

task automatic lk_test_liveness_flap();
  tb_lookup                    items      [$];
  bit          [PortCount-1:0] live       [4];
  gbl_result_t                 choice     [4];
  gbl_result_t                 care;
  longint                      since      [2];
  bit                          state      [2];
  bit                          allowed;
  int                          enforced;
  int                          violations;
  string                       got;

  lk_failover_setup();
  for (int combo = 0; combo < 4; combo++) begin
    live[combo] = lk_live;
    live[combo][LkPortPrimary] = combo[0];
    live[combo][LkPortBackup] = combo[1];
  end
  lk_send_random(0, 1, 2, 3000, "flapping ports", 1'b0);
  items = lk_serve_items;
  lk_flap_run = 1'b1;
  fork
    lk_flapper(0, LkPortPrimary);
    lk_flapper(1, LkPortBackup);
  join_none
  while (key_q.size() != 0) @(posedge clk_i);
  lk_flap_run = 1'b0;
  repeat (60) @(posedge clk_i);
  lk_wait(200000);

  enforced   = 0;
  violations = 0;
  foreach (items[i]) begin
    care = '1;
    for (int combo = 0; combo < 4; combo++) begin
      choice[combo] = lk_model.predict(items[i].key, live[combo]);
      care &= lk_model.last_care;
    end
    allowed = 1'b0;
    for (int combo = 0; combo < 4; combo++) begin
      if (ref_result_match(items[i].result, choice[combo], care)) allowed = 1'b1;
    end
    for (int which = 0; which < 2; which++)
    state[which] = lk_flap_state(which, items[i].offer_cycle, since[which]);
    // Primary down long enough: the backup if it is settled up, a trap if it is settled down
    if (!state[0] && items[i].offer_cycle - since[0] >= LkFailoverTarget &&
        items[i].offer_cycle - since[1] >= LkFailoverTarget) begin
      enforced++;
      allowed &= ref_result_match(items[i].result, choice[{state[1], 1'b0}], care);
    end
    if (!allowed) begin
      got = ref_result_str(items[i].result);
      violations++;
      if (violations <= 5)
        lk_fail($sformatf(
                "flapping ports: key %0d offered at %0d, primary %0d since %0d, backup %0d since %0d: got %s",
                items[i].seq,
                items[i].offer_cycle,
                state[0],
                since[0],
                state[1],
                since[1],
                got
                ));
    end
  end
  lk_check(violations == 0, $sformatf(
           "flapping ports: %0d results broke the liveness rules", violations));
  lk_check(enforced > 100, $sformatf(
           "flapping ports: only %0d results fell under the 16-clock rule", enforced));
  tb_info($sformatf(
          "flapping ports: %0d primary and %0d backup changes, %0d results under the 16-clock rule",
          lk_flap_cycle[0].size(),
          lk_flap_cycle[1].size(),
          enforced
          ));
  lk_require(RsnNoMember, 20, "flapping ports");
  lk_require_backup(100, "flapping ports");
endtask

// Both members dead, then one back
task automatic lk_test_both_dead();
  lk_failover_setup();
  lk_set_port_quiet(LkPortPrimary, 1'b0);
  lk_set_port_quiet(LkPortBackup, 1'b0);
  lk_send_random(0, 1, 2, 200, "both dead");
  lk_set_port_quiet(LkPortBackup, 1'b1);
  lk_send_random(0, 1, 2, 200, "backup back");
  lk_set_port_quiet(LkPortPrimary, 1'b1);
  lk_send_random(0, 1, 2, 200, "both back");
  lk_wait();
  lk_require(RsnNoMember, 150, "both dead");
  lk_require_backup(150, "backup back");
endtask

// A group of two members backing each other up loses one, then the other
task automatic lk_test_last_member();
  lk_setup();
  lk_model.nexthop[1]   = lk_hop(LkPortPrimary, 20'hAAAAA, 1);
  lk_model.nexthop[2]   = lk_hop(LkPortBackup, 20'hBBBBB, 2);
  lk_model.und_group[1] = lk_group(5, 64, 2);
  for (int b = 0; b < 32; b++) begin
    lk_model.und_bucket[64+b] = (b % 2) ? lk_bucket(1, 2, 0, 1) : lk_bucket(2, 1, 1, 0);
  end
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdUnderlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdUnderlay, 1));
  lk_load("last member");
  lk_send_random(0, 1, 2, 200, "two live");
  lk_set_port_quiet(LkPortPrimary, 1'b0);
  lk_send_random(0, 1, 2, 200, "one live");
  lk_set_port_quiet(LkPortBackup, 1'b0);
  lk_send_random(0, 1, 2, 200, "none live");
  lk_wait();
  lk_require(RsnNoMember, 150, "none live");
  lk_require_backup(50, "one live");
endtask

// The down bit of the primary underlay group moves overlay traffic to the backup group
task automatic lk_test_overlay_down();
  lk_setup();
  lk_model.nexthop[1] = lk_hop(1, 20'h11111, 1);
  lk_model.nexthop[2] = lk_hop(2, 20'h22222, 2);
  lk_model.nexthop[3] = lk_hop(3, 20'h33333, 3);
  lk_model.und_group[10] = lk_group(4, 0, 0);
  lk_model.und_group[11] = lk_group(4, 16, 1);
  lk_model.und_group[12] = lk_group(4, 32, 2);
  for (int b = 0; b < 16; b++) begin
    lk_model.und_bucket[b] = lk_bucket(1);
    lk_model.und_bucket[16+b] = lk_bucket(2);
    lk_model.und_bucket[32+b] = lk_bucket(3);
  end
  // Overlay group 1: primary 10, backup 11. Overlay group 2: primary 10, no backup.
  lk_model.ovl_group[1] = lk_group(4, 0, 3);
  lk_model.ovl_group[2] = lk_group(4, 16, 3);
  for (int b = 0; b < 16; b++) begin
    lk_model.ovl_bucket[b] = lk_bucket(10, 11);
    lk_model.ovl_bucket[16+b] = lk_bucket(10);
  end
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdOverlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdOverlay, 1));
  lk_model.add_route(1, FamilyV4, 0, '0, lk_fwd(FwdOverlay, 2));
  lk_model.add_route(1, FamilyV6, 0, '0, lk_fwd(FwdOverlay, 2));
  lk_load("overlay down");

  lk_send_random(0, 2, 3, 100, "no group down");
  lk_wait();

  lk_queue_down(10, 1'b1);
  lk_run_cmds("group 10 down");
  lk_model.down[10] = 1'b1;
  lk_send_random(0, 2, 3, 100, "group 10 down");
  lk_wait();

  // The backup's own down bit does not matter
  lk_queue_down(11, 1'b1);
  lk_run_cmds("group 11 down too");
  lk_model.down[11] = 1'b1;
  lk_send_random(0, 2, 3, 60, "groups 10 and 11 down");
  lk_wait();

  lk_queue_down(10, 1'b0);
  lk_queue_down(11, 1'b0);
  lk_run_cmds("groups up");
  lk_model.down[10] = 1'b0;
  lk_model.down[11] = 1'b0;
  lk_send_random(0, 2, 3, 100, "groups up again");
  lk_wait();
  lk_require(RsnNone, 300, "overlay down");
endtask

// ---------------------------------------------------------------------------
// Hashes
// ---------------------------------------------------------------------------

task automatic lk_hash_setup();
  lk_setup();
  lk_model_hash_groups();
endtask

// Keys in a symmetric VRF hash like their reverse; in the plain VRF with the
// same seeds they follow the model
task automatic lk_test_symmetric();
  gbl_key_t key;
  gbl_key_t reverse;
  tb_lookup pairs   [$];
  int       differ;
  lk_hash_setup();
  for (int sel = 0; sel < 4; sel++) begin
    lk_hash_vrf(4 + sel, sel, lk_seed(1'b1, 16'h1D0F, 32'h1234_5678));
    lk_hash_vrf(8 + sel, sel, lk_seed(1'b0, 16'h1D0F, 32'h1234_5678));
  end
  lk_load("symmetric");
  differ = 0;
  for (int k = 0; k < 120; k++) begin
    for (int sel = 0; sel < 4; sel++) begin
      for (int vrf_base = 4; vrf_base <= 8; vrf_base += 4) begin
        key = lk_key(vrf_base + sel, k % 2, lk_random_addr(k % 2));
        key.src_addr = lk_random_addr(k % 2);
        if (k % 10 == 3) key.src_addr = key.dst_addr;
        if (k % 20 == 13) begin
          key.src_addr = key.dst_addr;
          key.src_port = key.dst_port;
        end
        // Equal IPv4 addresses may differ above bit 31, which the order ignores
        if (key.family == FamilyV4 && k % 4 == 3)
          key.src_addr[127:32] = {$urandom, $urandom, $urandom};
        reverse = key;
        reverse.key_id = 16'(lk_key_id++);
        reverse.src_addr = key.dst_addr;
        reverse.dst_addr = key.src_addr;
        reverse.src_port = key.dst_port;
        reverse.dst_port = key.src_port;
        pairs.push_back(lk_send(key, $sformatf("symmetric=%0d sel %0d", vrf_base == 4, sel)));
        pairs.push_back(lk_send(
                        reverse, $sformatf("symmetric=%0d sel %0d reversed", vrf_base == 4, sel)));
      end
    end
  end
  lk_wait();
  for (int i = 0; i < pairs.size(); i += 2) begin
    if (pairs[i].key.vrf < 8) begin
      lk_check(pairs[i].result.nexthop == pairs[i+1].result.nexthop, $sformatf(
               "symmetric VRF %0d: a key and its reverse land in buckets %0d and %0d",
               pairs[i].key.vrf,
               pairs[i].result.nexthop,
               pairs[i+1].result.nexthop
               ));
    end else if (pairs[i].result.nexthop != pairs[i+1].result.nexthop) begin
      differ++;
    end
  end
  lk_check(differ > 100, $sformatf(
           "plain VRFs: only %0d of 480 reversed keys changed bucket", differ));
  lk_require(RsnNone, 1500, "symmetric");
endtask

// The same keys in VRFs with different seeds
task automatic lk_test_vrf_seeds();
  gbl_key_t key;
  lk_hash_setup();
  for (int v = 0; v < 12; v++) begin
    lk_hash_vrf(2 + v, v % 4, lk_seed(v[0], 16'($urandom), $urandom));
  end
  lk_hash_vrf(14, 0, lk_seed(1'b0, 16'h0000, 32'h0000_0000));
  lk_hash_vrf(15, 2, lk_seed(1'b0, 16'hFFFF, 32'hFFFF_FFFF));
  lk_load("VRF seeds");
  for (int k = 0; k < 60; k++) begin
    key = lk_key(0, k % 2, lk_random_addr(k % 2));
    for (int v = 2; v < 16; v++) begin
      key.vrf = 10'(v);
      key.key_id = 16'(lk_key_id++);
      void'(lk_send(key, $sformatf("VRF %0d", v)));
    end
  end
  lk_wait();
  lk_require(RsnNone, 700, "VRF seeds");
endtask

// CRC-32 and CRC-16 from Python's zlib and binascii, seen through the bucket
// offset; each vector uses four VRFs, one per hash select
task automatic lk_test_crc();
  int                  fd;
  int                  fields;
  int unsigned         family;
  int unsigned         symmetric;
  bit          [127:0] src;
  bit          [127:0] dst;
  int unsigned         protocol;
  int unsigned         src_port;
  int unsigned         dst_port;
  int unsigned         label;
  bit          [ 31:0] seed32;
  bit          [ 15:0] seed16;
  bit          [ 31:0] crc32;
  bit          [ 15:0] crc16;
  string               line;
  gbl_key_t            keys       [$];
  bit          [ 31:0] want32     [$];
  bit          [ 15:0] want16     [$];
  bit                  want_sym   [$];
  bit          [ 31:0] want_seed32[$];
  bit          [ 15:0] want_seed16[$];
  gbl_key_t            key;
  tb_lookup            item;
  gbl_result_t         expected;
  int                  batch;
  int                  vectors;
  int                  checked;
  int unsigned         vrf;
  bit          [ 15:0] hash;

  lk_hash_setup();
  fd = lk_open("crc_vectors.txt");
  if (fd == 0) return;
  while ($fgets(
      line, fd
  )) begin
    if (line.len() < 2 || line[0] == "#") continue;
    fields = $sscanf(
        line,
        "%d %d %h %h %h %h %h %h %h %h %h %h",
        family,
        symmetric,
        src,
        dst,
        protocol,
        src_port,
        dst_port,
        label,
        seed32,
        seed16,
        crc32,
        crc16
    );
    if (fields != 12) begin
      lk_fail($sformatf("crc_vectors.txt: unparsed line: %s", line));
      continue;
    end
    key = '0;
    key.family = family[0];
    key.src_addr = src;
    key.dst_addr = dst;
    key.protocol = 8'(protocol);
    key.src_port = 16'(src_port);
    key.dst_port = 16'(dst_port);
    key.flow_label = 20'(label);
    keys.push_back(key);
    want32.push_back(crc32);
    want16.push_back(crc16);
    want_sym.push_back(symmetric[0]);
    want_seed32.push_back(seed32);
    want_seed16.push_back(seed16);
  end
  $fclose(fd);
  if (keys.size() == 0) begin
    lk_fail("no CRC vectors read");
    return;
  end

  // VRFs 4 and up, four to a vector
  batch = (VrfCount - 4) / 4;
  if (batch > 64) batch = 64;
  for (int v = 0; v < batch; v++) begin
    for (int sel = 0; sel < 4; sel++) lk_hash_vrf(4 + 4 * v + sel, sel, lk_seed(1'b0, '0, '0));
  end
  lk_load("CRC routes");

  checked = 0;
  for (int first = 0; first < keys.size(); first += batch) begin
    vectors = (keys.size() - first < batch) ? keys.size() - first : batch;
    for (int v = 0; v < vectors; v++) begin
      for (int sel = 0; sel < 4; sel++) begin
        vrf = 4 + 4 * v + sel;
        lk_model.seed[vrf] = lk_seed(want_sym[first+v], want_seed16[first+v], want_seed32[first+v]);
        lk_queue_seed(vrf, lk_model.seed[vrf]);
      end
    end
    lk_run_cmds("CRC seeds");
    for (int v = 0; v < vectors; v++) begin
      for (int sel = 0; sel < 4; sel++) begin
        vrf = 4 + 4 * v + sel;
        key = keys[first+v];
        key.vrf = 10'(vrf);
        key.key_id = 16'(lk_key_id++);
        key.ingress_port = 8'($urandom);
        hash = ref_hash_pick(want32[first+v], want16[first+v], 2'(sel));
        expected = tb_forward(key.key_id, 8'd0, ref_bucket_offset(hash, LkHashLog2), '0, 1'b0);
        // The model must agree with Python before it is trusted elsewhere
        if (((lk_model.predict(key, lk_live) ^ expected) & lk_model.last_care) != '0)
          lk_fail($sformatf("model disagrees with CRC vector %0d select %0d", first + v, sel));
        item = key_send(key);
        item.mask = lk_model.last_care;
        item.add_expect(expected);
        item.label = $sformatf("CRC vector %0d hash select %0d", first + v, sel);
        checked++;
      end
    end
    lk_wait();
  end
  tb_info($sformatf(
          "CRC: %0d vectors, %0d lookups checked against zlib.crc32 and binascii.crc_hqx",
          keys.size(),
          checked
          ));
  lk_require(RsnNone, 1000, "CRC");
endtask

// ---------------------------------------------------------------------------
// Parity
// ---------------------------------------------------------------------------

// Routes shared by the parity tests: a few levels deep on 10.1.2.0 and 2001:db8:1::
task automatic lk_parity_routes();
  lk_setup();
  for (int n = 1; n <= 12; n++) lk_model.nexthop[n] = lk_hop(n, 20'h01000 * n, n);
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1));
  lk_model.add_route(0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 2));
  lk_model.add_route(0, FamilyV4, 16, 128'h0A01_0000, lk_fwd(FwdNexthop, 3));
  lk_model.add_route(0, FamilyV4, 24, 128'h0A01_0200, lk_fwd(FwdNexthop, 4));
  lk_model.add_route(0, FamilyV4, 24, 128'h0A01_1100, lk_fwd(FwdNexthop, 5));
  lk_model.add_route(0, FamilyV4, 24, 128'h0A01_2100, lk_fwd(FwdNexthop, 6));
  lk_model.add_route(0, FamilyV4, 28, 128'h1401_0280, lk_fwd(FwdNexthop, 7));
  lk_model.add_route(0, FamilyV4, 8, 128'h1400_0000, lk_fwd(FwdNexthop, 8));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdNexthop, 9));
  lk_model.add_route(0, FamilyV6, 32, 128'h2001_0DB8 << 96, lk_fwd(FwdNexthop, 10));
  lk_model.add_route(0, FamilyV6, 48, 128'h2001_0DB8_0001 << 80, lk_fwd(FwdNexthop, 11));
  lk_model.add_route(0, FamilyV6, 64, 128'h2001_0DB8_0001_0002 << 64, lk_fwd(FwdNexthop, 12));
endtask

task automatic lk_parity_traffic(input string label);
  lk_send_spread(0, FamilyV4, 200, {label, " v4"});
  lk_send_spread(0, FamilyV6, 150, {label, " v6"});
  lk_send_inside(0, FamilyV4, 20, 128'h0A01_0000, 40, {label, " 10.1.0/20"});
  lk_wait();
endtask

// The first parity error is logged with its table and row
task automatic lk_check_perr_log(input int unsigned table_id, input int unsigned row,
                                 input string label);
  logic [31:0] value;
  lk_reg_read(RegPerrLog, value);
  lk_check(value[31] == 1'b1 && value[4:0] == 5'(table_id), $sformatf(
           "%s: PERR_LOG %08h, expected valid with table %0d", label, value, table_id));
  lk_reg_read(RegPerrAddr, value);
  lk_check(value == row, $sformatf("%s: PERR_ADDR %0d, expected row %0d", label, value, row));
  lk_reg_read(RegPerrCount, value);
  lk_check(value != 0, $sformatf("%s: PERR_COUNT is zero after a parity trap", label));
endtask

// Deepest full node on a path
function automatic int lk_full_level(int unsigned vrf, bit family, bit [127:0] addr);
  gbl_image_node_loc_t loc;
  for (int level = int'(ref_last_level(family)); level >= 1; level--) begin
    loc = lk_image.find_node(vrf, family, level, addr);
    if (loc.found && !loc.leaf) return level;
  end
  return -1;
endfunction

task automatic lk_test_parity_node();
  gbl_image_node_loc_t loc;
  int                  level;
  lk_parity_routes();
  lk_use_image = 1'b1;
  lk_load("parity routes");
  lk_parity_traffic("before the fault");

  level = lk_full_level(0, FamilyV4, 128'h0A01_0203);
  if (level < 0) begin
    lk_fail("parity node: no full node below the root on 10.1.2.3");
    return;
  end
  loc = lk_image.find_node(0, FamilyV4, level, 128'h0A01_0203);
  tb_info(
      $sformatf(
      "parity node: flipping parity of level %0d row %0d (table %0d)", level, loc.row, loc.table_id
      ));
  lk_queue_raw(loc.table_id, loc.row, lk_image.node_row[level][loc.row], RawParityFlip);
  lk_run_cmds("bad node");
  lk_model.mark_bad_node(0, FamilyV4, level, 128'h0A01_0203);
  lk_parity_traffic("bad node");
  lk_check_perr_log(loc.table_id, loc.row, "parity node");

  // The IPv6 root too: every IPv6 lookup of VRF 0 reads it
  lk_queue_raw(TblNode0, tb_root_row(FamilyV6, 0), lk_image.node_row[0][tb_root_row(FamilyV6, 0)],
               RawParityFlip);
  lk_run_cmds("bad IPv6 root");
  lk_model.mark_bad_node(0, FamilyV6, 0, '0);
  lk_parity_traffic("bad IPv6 root");

  // Good parity again
  lk_queue_raw(loc.table_id, loc.row, lk_image.node_row[level][loc.row], RawParityCompute);
  lk_queue_raw(TblNode0, tb_root_row(FamilyV6, 0), lk_image.node_row[0][tb_root_row(FamilyV6, 0)],
               RawParityCompute);
  lk_run_cmds("nodes repaired");
  lk_model.bad_node.delete();
  lk_parity_traffic("repaired");
  lk_require(RsnParity, 100, "parity node");
endtask

// One leaf of a row of two gets bad parity in its own half; its neighbour in the
// other half stays good
task automatic lk_test_parity_leaf();
  gbl_image_node_loc_t         locs [3];
  bit                  [127:0] addrs[3];
  word_t                       word;
  int                          bad;
  int                          good;
  lk_parity_routes();
  lk_use_image = 1'b1;
  lk_load("parity routes");
  addrs[0] = 128'h0A01_0203;
  addrs[1] = 128'h0A01_1103;
  addrs[2] = 128'h0A01_2103;
  for (int i = 0; i < 3; i++) locs[i] = lk_image.find_node(0, FamilyV4, 4, addrs[i]);
  bad = -1;
  for (int i = 0; i < 2; i++) begin
    if (bad < 0 && locs[i].found && locs[i+1].found && locs[i].leaf && locs[i+1].leaf &&
        locs[i].row == locs[i+1].row) begin
      bad  = i;
      good = i + 1;
    end
  end
  if (bad < 0) begin
    lk_fail("parity leaf: the image has no row holding two of the sibling leaves");
    return;
  end
  word = lk_image.node_row[4][locs[bad].row];
  word[locs[bad].half*HalfWidth+HalfWidth-1] = ~word[locs[bad].half*HalfWidth+HalfWidth-1];
  tb_info($sformatf(
          "parity leaf: flipping the parity of half %0d of level 4 row %0d; half %0d stays good",
          locs[bad].half,
          locs[bad].row,
          locs[good].half
          ));
  lk_queue_raw(locs[bad].table_id, locs[bad].row, word, RawParityVerbatim);
  lk_run_cmds("bad leaf");
  lk_model.mark_bad_node(0, FamilyV4, 4, addrs[bad]);
  lk_send_inside(0, FamilyV4, 20, addrs[bad], 40, "bad leaf");
  lk_send_inside(0, FamilyV4, 20, addrs[good], 40, "good leaf in the same row");
  lk_parity_traffic("bad leaf");
  lk_check_perr_log(locs[bad].table_id, locs[bad].row, "parity leaf");
  lk_require(RsnParity, 40, "parity leaf");
endtask

task automatic lk_test_parity_result();
  int    entry;
  int    word_index;
  string names[$];
  word_t word;
  lk_parity_routes();
  lk_use_image = 1'b1;
  lk_load("parity routes");
  entry = lk_image.find_entry(0, FamilyV4, 24, 128'h0A01_0200);
  if (entry < 0) begin
    lk_fail("parity result: route 10.1.2.0/24 has no entry");
    return;
  end
  word_index = entry / 2;
  lk_image.word_routes(word_index, names);
  word = img_result_word(
      lk_image.entry.exists(
          2 * word_index
      ) ? lk_image.entry[2*word_index] : '0,
      lk_image.entry.exists(
          2 * word_index + 1) ? lk_image.entry[2*word_index+1] : '0
  );
  tb_info($sformatf(
          "parity result: flipping parity of result word %0d, which holds %0d routes",
          word_index,
          names.size()
          ));
  lk_queue_raw(TblResult, word_index, word, RawParityFlip);
  lk_run_cmds("bad result word");
  foreach (names[i]) lk_model.bad_result[names[i]] = 1'b1;
  lk_parity_traffic("bad result word");
  lk_send_inside(0, FamilyV4, 24, 128'h0A01_0200, 40, "10.1.2.0/24");
  lk_wait();
  lk_check_perr_log(TblResult, word_index, "parity result");
  lk_require(RsnParity, 40, "parity result");
endtask

task automatic lk_test_parity_bucket();
  lk_setup();
  lk_model_groups();
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdUnderlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdOverlay, 1));
  lk_load("parity buckets");
  lk_send_random(0, 1, 2, 100, "before the fault");
  lk_wait();

  // Underlay bucket 5 of group 1, then overlay bucket 3 of overlay group 1
  lk_queue_raw(TblUndBucket, 5, img_bucket_word(lk_model.und_bucket[5]), RawParityFlip);
  lk_run_cmds("bad underlay bucket");
  lk_model.bad_und_bucket[5] = 1'b1;
  lk_send_random(0, 1, FamilyV4, 300, "bad underlay bucket");
  lk_wait();
  lk_check_perr_log(TblUndBucket, 5, "parity underlay bucket");

  lk_queue_raw(TblOvlBucket, int'(lk_model.ovl_group[1].bucket_base) + 3, img_bucket_word(
               lk_model.ovl_bucket[int'(lk_model.ovl_group[1].bucket_base)+3]), RawParityFlip);
  lk_run_cmds("bad overlay bucket");
  lk_model.bad_ovl_bucket[int'(lk_model.ovl_group[1].bucket_base)+3] = 1'b1;
  lk_send_random(0, 1, 2, 300, "bad overlay bucket");
  lk_wait();
  lk_require(RsnParity, 10, "parity buckets");
endtask

// Next hops: a backup is read from copy B, a primary from copy A
task automatic lk_test_parity_nexthop();
  lk_setup();
  for (int n = 10; n < 13; n++) lk_model.nexthop[n] = lk_hop(n - 9, 20'h00100 + n, n % 16);
  for (int n = 20; n < 22; n++) lk_model.nexthop[n] = lk_hop(n - 16, 20'h00200 + n, n % 16);
  lk_model.und_group[7] = lk_group(4, 32, 0);
  for (int b = 0; b < 16; b++) lk_model.und_bucket[32+b] = lk_bucket(10 + b % 3, 20 + b % 2);
  lk_model.add_route(0, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdUnderlay, 7));
  lk_load("parity next hops");
  lk_send_inside(0, FamilyV4, 8, 128'h0A00_0000, 100, "before the fault");
  lk_wait();

  // Copy B of backup 20 only, so primaries read from copy A stay good
  lk_queue_raw(TblNexthopB, 20, img_nexthop_word(lk_model.nexthop[20]), RawParityFlip);
  lk_run_cmds("bad backup next hop");
  lk_model.bad_nexthop_b[20] = 1'b1;
  lk_send_inside(0, FamilyV4, 8, 128'h0A00_0000, 200, "bad backup next hop");
  lk_wait();
  lk_check_perr_log(TblNexthopB, 20, "parity backup next hop");
  lk_require(RsnParity, 40, "parity backup next hop");
  lk_require(RsnNone, 40, "buckets whose backup is good");
endtask

// Group entries and seeds: every lookup that reads them traps
task automatic lk_test_parity_group();
  lk_setup();
  lk_model_groups();
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdUnderlay, 2));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdOverlay, 2));
  lk_model.add_route(1, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 3));
  lk_model.add_route(1, FamilyV6, 8, 128'hFF << 120, lk_fwd(FwdNexthop, 3));
  lk_model.seed[1] = lk_seed(1'b1, 16'hABCD, 32'h0BAD_F00D);
  lk_load("parity groups");
  lk_send_random(0, 2, 3, 100, "before the fault");
  lk_wait();

  lk_queue_raw(TblUndGroup, 2, img_group_word(lk_model.und_group[2]), RawParityFlip);
  lk_run_cmds("bad underlay group");
  lk_model.bad_und_group[2] = 1'b1;
  lk_send_random(0, 1, 2, 100, "bad underlay group");
  lk_wait();
  lk_check_perr_log(TblUndGroup, 2, "parity underlay group");

  lk_queue_raw(TblOvlGroup, 2, img_group_word(lk_model.ovl_group[2]), RawParityFlip);
  lk_run_cmds("bad overlay group");
  lk_model.bad_ovl_group[2] = 1'b1;
  lk_send_random(0, 1, 2, 100, "bad overlay group");
  lk_wait();

  // A bad seed traps every lookup of its VRF, misses and direct next hops included
  lk_queue_raw(TblSeed, 1, img_seed_word(lk_model.seed[1]), RawParityFlip);
  lk_run_cmds("bad seed");
  lk_model.bad_seed[1] = 1'b1;
  lk_send_random(1, 1, 2, 100, "bad seed");
  lk_wait();
  lk_require(RsnParity, 250, "parity groups and seed");
endtask

// ---------------------------------------------------------------------------
// Empty buckets, the last VRF, activity stamps
// ---------------------------------------------------------------------------

// A bucket whose primary is not valid traps with reason no member, whatever its backup
task automatic lk_test_bucket_empty();
  gbl_bucket_t bucket;
  lk_setup();
  lk_model.nexthop[1]   = lk_hop(1, 20'h11111, 1);
  lk_model.nexthop[2]   = lk_hop(2, 20'h22222, 2);
  lk_model.und_group[1] = lk_group(4, 0, 0);
  lk_model.und_group[2] = lk_group(4, 16, 1);
  lk_model.ovl_group[1] = lk_group(4, 0, 2);
  for (int b = 0; b < 16; b++) begin
    // Group 1: every fourth bucket empty, every fourth has only a backup
    bucket = lk_bucket(1, 2);
    if (b % 4 == 1) bucket = '0;
    if (b % 4 == 2) bucket.primary.valid = 1'b0;
    lk_model.und_bucket[b] = bucket;
    lk_model.und_bucket[16+b] = lk_bucket(2);
    // Overlay group 1: the same pattern over underlay groups 2 and 1
    bucket = lk_bucket(2, 1);
    if (b % 4 == 1) bucket = '0;
    if (b % 4 == 2) bucket.primary.valid = 1'b0;
    lk_model.ovl_bucket[b] = bucket;
  end
  // Buckets 1, 5, 9 and 13 are written as zero; the image leaves them out, so
  // they keep the empty value from initialization
  for (int b = 1; b < 16; b += 4) begin
    lk_model.und_bucket.delete(b);
    lk_model.ovl_bucket.delete(b);
  end
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdUnderlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdOverlay, 1));
  lk_load("empty buckets");
  lk_send_random(0, 1, 2, 400, "empty buckets");
  lk_wait();
  lk_require(RsnNoMember, 100, "empty buckets");
  lk_require(RsnNone, 100, "empty buckets");
endtask

// The last VRF of the build, the last rows of the root table
task automatic lk_test_last_vrf();
  lk_setup();
  for (int n = 1; n <= 4; n++) lk_model.nexthop[n] = lk_hop(n, 20'h01010 * n, n);
  lk_model.add_route(VrfCount - 1, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1));
  lk_model.add_route(VrfCount - 1, FamilyV4, 24, 128'hC0A8_0100, lk_fwd(FwdNexthop, 2));
  lk_model.add_route(VrfCount - 1, FamilyV6, 0, '0, lk_fwd(FwdNexthop, 3));
  lk_model.add_route(VrfCount - 1, FamilyV6, 64, 128'h2001_0DB8_0000_0001 << 64, lk_fwd(
                     FwdNexthop, 4));
  lk_model.add_route(VrfCount - 2, FamilyV4, 8, 128'h0A00_0000, lk_fwd(FwdNexthop, 4));
  lk_load("last VRF");
  lk_send_random(VrfCount - 2, 2, 3, 200, "last two VRFs");
  lk_send_inside(VrfCount - 1, FamilyV4, 24, 128'hC0A8_0100, 50, "last VRF /24");
  lk_send_inside(VrfCount - 1, FamilyV6, 64, 128'h2001_0DB8_0000_0001 << 64, 50, "last VRF /64");
  lk_wait();
  lk_require(RsnNone, 200, "last VRF");
endtask

// Every bucket read stamps the bucket's activity entry with TIME
task automatic lk_test_activity();
  logic          [31:0] time_value;
  logic          [31:0] time_later;
  bit                   hit          [2] [int];
  gbl_key_t             keys         [$];
  bit            [31:0] crc32;
  bit            [15:0] crc16;
  gbl_bucket_t          bucket;
  int unsigned          bucket_index;
  int unsigned          underlay;
  word_t                word;
  gbl_status_e          status;
  gbl_activity_t        activity;
  int                   checked;

  lk_setup();
  lk_model.nexthop[1]   = lk_hop(1, 20'h11111, 1);
  lk_model.und_group[1] = lk_group(5, 64, 0);
  lk_model.und_group[2] = lk_group(4, 96, 2);
  lk_model.ovl_group[1] = lk_group(5, 32, 1);
  for (int b = 0; b < 32; b++) lk_model.und_bucket[64+b] = lk_bucket(1);
  for (int b = 0; b < 16; b++) lk_model.und_bucket[96+b] = lk_bucket(1);
  for (int b = 0; b < 32; b++) lk_model.ovl_bucket[32+b] = lk_bucket(1 + b % 2);
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdUnderlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdOverlay, 1));
  lk_load("activity");

  // Let the time run, then stop it so every stamp is known
  lk_reg_write(RegTimeTick, 32'd7);
  repeat (200) @(posedge clk_i);
  lk_reg_write(RegTimeTick, 32'd0);
  repeat (20) @(posedge clk_i);
  lk_reg_read(RegTime, time_value);
  repeat (40) @(posedge clk_i);
  lk_reg_read(RegTime, time_later);
  lk_check(
      time_value == time_later && time_value != 0, $sformatf(
      "activity: TIME read %0d then %0d with TIME_TICK 0 after running at 7", time_value, time_later
      ));

  lk_send_random(0, 1, 2, 12, "activity");
  lk_wait();

  // Buckets the model says were read, at both levels
  foreach (res_log[i]) begin
    if (res_log[i].seq < lookup_seq - 12) continue;
    lk_model.key_hash(res_log[i].key, crc32, crc16);
    underlay = 1;
    if (res_log[i].key.family == FamilyV6) begin
      void'(lk_model.group_stage(LvlOverlay, 1, crc32, crc16, bucket, bucket_index));
      hit[LvlOverlay][bucket_index] = 1'b1;
      underlay = bucket.primary.target;
    end
    void'(lk_model.group_stage(LvlUnderlay, underlay, crc32, crc16, bucket, bucket_index));
    hit[LvlUnderlay][bucket_index] = 1'b1;
  end

  checked = 0;
  for (int level = 0; level < 2; level++) begin
    for (int b = (level == LvlOverlay) ? 32 : 64; b < ((level == LvlOverlay) ? 64 : 112); b++) begin
      lk_raw_read((level == LvlOverlay) ? TblOvlActivity : TblUndActivity, b, word, status);
      activity = word[$bits(gbl_activity_t)-1:0];
      lk_check(status == StOk, $sformatf("activity: raw read status %02h", status));
      lk_check(word[$bits(gbl_activity_t)] == ^activity && word[191:$bits(gbl_activity_t)+1] == '0,
               $sformatf(
               "activity: level %0d bucket %0d word %05h has bad parity or high bits",
               level,
               b,
               word[31:0]
               ));
      if (hit[level].exists(b)) begin
        lk_check(activity.stamp == time_value[ActTimeWidth-1:0] && !activity.idle_mark, $sformatf(
                 "activity: level %0d bucket %0d read by a lookup holds %05h, expected stamp %0d",
                 level,
                 b,
                 word[31:0],
                 time_value
                 ));
        checked++;
      end else begin
        lk_check(activity == '0, $sformatf(
                 "activity: level %0d bucket %0d read by no lookup holds %05h", level, b, word[31:0]
                 ));
      end
    end
  end
  lk_check(checked >= 8, $sformatf("activity: only %0d buckets were read", checked));
  tb_info($sformatf("activity: %0d stamped buckets checked at time %0d", checked, time_value));
endtask

// ---------------------------------------------------------------------------
// Latency
// ---------------------------------------------------------------------------

// Keys far apart, so each result meets an empty FIFO
task automatic lk_test_latency();
  tb_lookup items[$];
  longint   worst[2];
  longint   best[2];
  string    family_name[2];
  lk_setup();
  lk_model.nexthop[1]   = lk_hop(1, 20'h11111, 1);
  lk_model.und_group[1] = lk_group(4, 0, 0);
  for (int b = 0; b < 16; b++) lk_model.und_bucket[b] = lk_bucket(1);
  lk_model.ovl_group[1] = lk_group(4, 0, 0);
  for (int b = 0; b < 16; b++) lk_model.ovl_bucket[b] = lk_bucket(1);
  lk_model.add_route(0, FamilyV4, 32, 128'h0A01_0203, lk_fwd(FwdOverlay, 1));
  lk_model.add_route(0, FamilyV4, 0, '0, lk_fwd(FwdNexthop, 1));
  lk_model.add_route(0, FamilyV6, 64, 128'h2001_0DB8_0001_0002 << 64, lk_fwd(FwdOverlay, 1));
  lk_model.add_route(0, FamilyV6, 0, '0, lk_fwd(FwdNexthop, 1));
  lk_load("latency");
  family_name[0] = "IPv4";
  family_name[1] = "IPv6";
  for (int f = 0; f < 2; f++) begin
    worst[f] = -1;
    best[f]  = -1;
  end
  for (int k = 0; k < 40; k++) begin
    items.push_back(
        lk_send(
        lk_key(0, FamilyV4, (k % 2) ? 128'h0A01_0203 : lk_random_addr(FamilyV4)), "latency v4"));
    lk_wait();
    items.push_back(lk_send(
                    lk_key(
                        0,
                        FamilyV6,
                        (k % 2) ? (128'h2001_0DB8_0001_0002 << 64) : lk_random_addr(
                            FamilyV6)
                    ),
                    "latency v6"
                    ));
    lk_wait();
  end
  foreach (items[i]) begin
    if (items[i].offer_cycle < 0) continue;
    if (worst[items[i].key.family] < items[i].offer_cycle - items[i].accept_cycle)
      worst[items[i].key.family] = items[i].offer_cycle - items[i].accept_cycle;
    if (best[items[i].key.family] < 0 || best[items[i].key.family] > items[i].offer_cycle - items[i].accept_cycle)
      best[items[i].key.family] = items[i].offer_cycle - items[i].accept_cycle;
  end
  for (int f = 0; f < 2; f++) begin
    $display(
        "LATENCY %s lookups: %0d to %0d clocks from key acceptance to first offer (target at most %0d)",
        family_name[f], best[f], worst[f], TargetLatencyMax);
    lk_check(worst[f] >= 0 && worst[f] <= TargetLatencyMax && best[f] == worst[f], $sformatf(
             "%s latency %0d to %0d clocks, target a fixed latency of at most %0d",
             family_name[f],
             best[f],
             worst[f],
             TargetLatencyMax
             ));
  end
endtask

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------

// Every lookup test ends by reporting the outcomes and queued errors
`define GBL_LK_TEST(NAME, BODY) \
  task automatic test_``NAME(); \
    BODY; \
    lk_outcomes(); \
    lk_flush_errors(); \
  endtask \
  `GBL_TB_TEST(NAME)

`GBL_LK_TEST(lookup_default_nexthop, lk_test_default_nexthop())
`GBL_LK_TEST(lookup_one_group, lk_test_one_group())
`GBL_LK_TEST(lookup_nexthop, lk_test_nexthop())
`GBL_LK_TEST(lookup_underlay, lk_test_underlay())
`GBL_LK_TEST(lookup_overlay, lk_test_overlay())
`GBL_LK_TEST(lookup_drop_trap, lk_test_drop_trap())
`GBL_LK_TEST(lookup_special_bits, lk_test_special_bits())
`GBL_LK_TEST(lookup_miss, lk_test_miss())
`GBL_LK_TEST(lookup_group_invalid, lk_test_group_invalid())
`GBL_LK_TEST(lookup_group_range, lk_test_group_range())
`GBL_LK_TEST(lookup_all_groups, lk_test_all_groups())
`GBL_LK_TEST(lookup_bad_vrf, lk_test_bad_vrf())
`GBL_LK_TEST(lookup_failover, lk_test_failover())
`GBL_LK_TEST(lookup_failover_full_fifo, lk_test_failover_full_fifo())
`GBL_LK_TEST(lookup_liveness_flap, lk_test_liveness_flap())
`GBL_LK_TEST(lookup_both_dead, lk_test_both_dead())
`GBL_LK_TEST(lookup_last_member, lk_test_last_member())
`GBL_LK_TEST(lookup_overlay_down, lk_test_overlay_down())
`GBL_LK_TEST(lookup_symmetric, lk_test_symmetric())
`GBL_LK_TEST(lookup_vrf_seeds, lk_test_vrf_seeds())
`GBL_LK_TEST(lookup_crc, lk_test_crc())
// ---------------------------------------------------------------------------
// Next level's request decided in the compute clock
// ---------------------------------------------------------------------------

// Row of the next level that a node's child count points at for a chunk,
// child or not, as the image places a node's children
function automatic int unsigned lk_child_row(input int unsigned level, input gbl_node_t node,
                                             input int unsigned chunk);
  int unsigned below;
  int unsigned row;
  below = 0;
  for (int c = 0; c < int'(chunk); c++) below += node.child_bitmap[c];
  row = node.child_leaf ? (int'(node.child_base) + below) / 2 : int'(node.child_base) / 2 + below;
  return row % NodeRows[level+1];
endfunction

// Address with the chunk of one level replaced
function automatic bit [127:0] lk_with_chunk(input bit family, input bit [127:0] addr,
                                             input int unsigned level, input int unsigned chunk);
  bit [127:0] bits;
  bit [127:0] field;
  bits  = ref_key_bits(family, addr);
  field = 128'((1 << Stride) - 1) << (128 - (level + 1) * Stride);
  bits  = (bits & ~field) | ((128'(chunk) << (128 - (level + 1) * Stride)) & field);
  return (family == FamilyV6) ? (bits << V6Pad) : (128'(bits >> (96 - V4Pad)) & 128'hFFFF_FFFF);
endfunction

// Full node of the IPv6 path of 2001:db8:1:2::/64 at the level nearest 3
function automatic int lk_v6_full_level(output gbl_image_node_loc_t loc);
  bit [127:0] addr;
  addr = 128'h2001_0DB8_0001_0002 << 64;
  for (int pick = 0; pick < int'(V6Levels); pick++) begin
    int level;
    level = (pick % 2 == 0) ? 3 + pick / 2 : 3 - (pick + 1) / 2;
    if (level < 1 || level + 1 >= int'(V6Levels)) continue;
    loc = lk_image.find_node(0, FamilyV6, level, addr);
    if (loc.found && !loc.leaf) return level;
  end
  return -1;
endfunction

// A walk that ends in a level's compute clock, because its chunk has no
// child, must not read the row its child count points at: a parity error
// planted there gives no trap and no log
task automatic lk_test_walk_end_parity();
  gbl_image_node_loc_t loc;
  gbl_node_t           node;
  bit          [127:0] addr;
  int                  level;
  int                  chunk;
  int unsigned         row;
  word_t               word;
  logic        [ 31:0] value;
  lk_parity_routes();
  lk_use_image = 1'b1;
  lk_load("parity routes");
  level = lk_v6_full_level(loc);
  if (level < 0) begin
    lk_fail("walk end: no full node with children on the IPv6 path");
    return;
  end
  node = gbl_node_t'(lk_image.node_row[level][loc.row][NodeWidth-1:0]);
  chunk = -1;
  for (int c = ChildBits - 1; c >= 0; c--) begin
    if (chunk < 0 && !node.child_bitmap[c]) chunk = c;
  end
  if (chunk < 0 || node.child_bitmap == '0) begin
    lk_fail($sformatf("walk end: level %0d node has no free chunk or no child", level));
    return;
  end
  addr = lk_with_chunk(FamilyV6, 128'h2001_0DB8_0001_0002 << 64, level, chunk);
  row = lk_child_row(level, node, chunk);
  word = (lk_image.node_row.exists(level + 1) && lk_image.node_row[level+1].exists(row)) ?
      lk_image.node_row[level+1][row] : tb_set_parity('0, RowWidth);
  tb_info($sformatf(
          "walk end: %h ends at level %0d, chunk %0d; flipping parity of level %0d row %0d",
          addr, level, chunk, level + 1, row));
  lk_queue_raw(int'(TblNode0) + level + 1, row, word, RawParityFlip);
  lk_run_cmds("bad row past the walk's end");
  for (int k = 0; k < 40; k++) void'(lk_send(lk_key(0, FamilyV6, addr), "walk ends above a bad row"));
  lk_wait();
  lk_reg_read(RegPerrLog, value);
  lk_check(value[31] == 1'b0, $sformatf("walk end: PERR_LOG %08h, expected no log", value));
  lk_reg_read(RegPerrCount, value);
  lk_check(value == 0, $sformatf("walk end: PERR_COUNT %0d, expected 0", value));
  lk_require(RsnNone, 40, "walk end");
endtask

// A lookup trapped on a level's word reads no further level: with a second
// error planted in the child row that word points at, one lookup logs one
// error, at the first level's row
task automatic lk_test_trap_second_parity();
  gbl_image_node_loc_t loc;
  gbl_image_node_loc_t child_loc;
  bit          [127:0] addr;
  int                  level;
  logic        [ 31:0] value;
  lk_parity_routes();
  lk_use_image = 1'b1;
  lk_load("parity routes");
  addr  = 128'h2001_0DB8_0001_0002 << 64;
  level = lk_v6_full_level(loc);
  if (level < 0) begin
    lk_fail("second error: no full node with children on the IPv6 path");
    return;
  end
  child_loc = lk_image.find_node(0, FamilyV6, level + 1, addr);
  if (!child_loc.found) begin
    lk_fail($sformatf("second error: no level %0d node on the path", level + 1));
    return;
  end
  tb_info($sformatf("second error: flipping level %0d row %0d and level %0d row %0d", level,
                    loc.row, level + 1, child_loc.row));
  lk_queue_raw(loc.table_id, loc.row, lk_image.node_row[level][loc.row], RawParityFlip);
  lk_queue_raw(child_loc.table_id, child_loc.row, lk_image.node_row[level+1][child_loc.row],
               RawParityFlip);
  lk_run_cmds("two bad rows on one path");
  lk_model.mark_bad_node(0, FamilyV6, level, addr);
  void'(lk_send(lk_key(0, FamilyV6, addr), "trapped above a second bad row"));
  lk_wait();
  lk_reg_read(RegPerrCount, value);
  lk_check(value == 1, $sformatf("second error: PERR_COUNT %0d after one lookup, expected 1",
                                 value));
  lk_check_perr_log(loc.table_id, loc.row, "second error");
  lk_require(RsnParity, 1, "second error");
endtask

`GBL_LK_TEST(lookup_parity_node, lk_test_parity_node())
`GBL_LK_TEST(lookup_parity_leaf, lk_test_parity_leaf())
`GBL_LK_TEST(lookup_parity_result, lk_test_parity_result())
`GBL_LK_TEST(lookup_parity_bucket, lk_test_parity_bucket())
`GBL_LK_TEST(lookup_parity_group, lk_test_parity_group())
`GBL_LK_TEST(lookup_walk_end_parity, lk_test_walk_end_parity())
`GBL_LK_TEST(lookup_trap_second_parity, lk_test_trap_second_parity())
`GBL_LK_TEST(lookup_parity_nexthop, lk_test_parity_nexthop())
`GBL_LK_TEST(lookup_latency, lk_test_latency())
`GBL_LK_TEST(lookup_bucket_empty, lk_test_bucket_empty())
`GBL_LK_TEST(lookup_last_vrf, lk_test_last_vrf())
`GBL_LK_TEST(lookup_activity, lk_test_activity())

task automatic lk_length_set(input string name);
  int lengths_v4[$];
  int lengths_v6[$];
  if (name == "lookup_every_length") lk_every_length(lengths_v4, lengths_v6);
  else if (name == "lookup_node_boundary") lk_node_boundary(lengths_v4, lengths_v6);
  else lk_stride_multiple(lengths_v4, lengths_v6);
  lk_lengths(lengths_v4, lengths_v6);
endtask

`GBL_LK_TEST(lookup_every_length, lk_length_set("lookup_every_length"))
`GBL_LK_TEST(lookup_node_boundary, lk_length_set("lookup_node_boundary"))
`GBL_LK_TEST(lookup_stride_multiple, lk_length_set("lookup_stride_multiple"))

`GBL_LK_TEST(lookup_random, lk_random_tables(2))
`GBL_LK_TEST(lookup_random_v4, lk_random_tables(0))
`GBL_LK_TEST(lookup_random_v6, lk_random_tables(1))

task automatic lk_random_backpressure();
  res_ready_pct = 60;
  key_gap_pct   = 10;
  lk_random_tables(2);
endtask
`GBL_LK_TEST(lookup_random_backpressure, lk_random_backpressure())

// The scrubber takes every cycle the lookups leave free
task automatic lk_random_scrub();
  lk_reg_write(RegScrubInterval, 32'd1);
  lk_random_tables(2);
endtask
`GBL_LK_TEST(lookup_random_scrub, lk_random_scrub())

task automatic lk_failover_backpressure();
  res_ready_pct = 60;
  lk_test_failover();
endtask
`GBL_LK_TEST(lookup_failover_backpressure, lk_failover_backpressure())

task automatic lk_liveness_flap_backpressure();
  res_ready_pct = 40;
  lk_test_liveness_flap();
endtask
`GBL_LK_TEST(lookup_liveness_flap_backpressure, lk_liveness_flap_backpressure())
