// A lookup in flight across a route commit returns the old or the new longest match
//
// We keep the trie routes that the route unit has completed with status ok,
// and the effect of each command it has accepted but not yet completed. A
// command counts as done once its completion has left the unit and its drain
// mark has passed. A lookup that starts when j commands are done and leaves
// the result merge when k are accepted must carry the longest match of the
// route set after one of commands j to k, with its length and forwarding
// index, or a miss where that set has none. Lookups that the long-prefix unit
// answers, that trap for parity or a bad VRF, or that follow a raw write to a
// trie table are not checked, because raw access bypasses the commit rule.
// verilator lint_off UNUSEDSIGNAL
module gbl_route_commit_chk
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               cmd_valid_i,
    input logic                               cmd_ready_i,
    input gbl_eng_cmd_t                       cmd_i,
    input logic                               cpl_valid_i,
    input logic                               cpl_ready_i,
    input gbl_eng_cpl_t                       cpl_i,
    input logic         [DrainCountWidth-1:0] retire_count_i,
    input logic                               lk_valid_i,
    input gbl_key_t                           lk_key_i,
    input logic                               res_valid_i,
    input gbl_lk_ctx_t                        res_ctx_i,
    input gbl_mnt_req_t [     TableCount-1:0] raw_req_i,
    input logic         [     TableCount-1:0] raw_gnt_i
);

  localparam int unsigned MaxLen = (V4AddrWidth > V6AddrWidth) ? V4AddrWidth : V6AddrWidth;

  typedef struct packed {
    logic [VrfWidth-1:0]  vrf;
    logic                 family;
    logic [LenWidth-1:0]  len;
    logic [AddrWidth-1:0] prefix;
  } route_key_t;

  typedef struct {
    logic noop;
    gbl_opcode_e op;
    logic [VrfWidth-1:0] vrf;
    logic family;
    int unsigned len;
    logic [AddrWidth-1:0] addr;
    gbl_fwd_t fwd;
    // Routes the command changed, with what they held before
    route_key_t changed[$];
    logic had[$];
    gbl_fwd_t was[$];
  } command_t;

  typedef struct {
    logic [VrfWidth-1:0] vrf;
    logic family;
    logic [AddrWidth-1:0] addr;
    int unsigned done;
  } lookup_t;

  typedef struct {
    logic hit;
    int unsigned len;
    gbl_fwd_t fwd;
  } match_t;

  gbl_fwd_t routes[route_key_t];
  command_t commands[int unsigned];
  lookup_t lookups[$];
  logic [DrainCountWidth-1:0] marks[$];
  logic mark_valid[$];
  int unsigned accepted;
  int unsigned completed;
  int unsigned done;
  logic raw_seen;
  logic mismatch;

  function automatic int unsigned family_len(input logic family);
    return family ? V6AddrWidth : V4AddrWidth;
  endfunction

  // Address bits of a family's prefix, top bits of its field
  function automatic logic [AddrWidth-1:0] prefix_of(input logic family, input int unsigned len,
                                                     input logic [AddrWidth-1:0] addr);
    logic [AddrWidth-1:0] mask;
    int unsigned top;
    top  = family ? AddrWidth : 32;
    mask = '0;
    for (int unsigned bit_idx = 0; bit_idx < len; bit_idx++) mask[top-1-bit_idx] = 1'b1;
    return addr & mask;
  endfunction

  function automatic route_key_t key_of(input logic [VrfWidth-1:0] vrf, input logic family,
                                        input int unsigned len, input logic [AddrWidth-1:0] addr);
    route_key_t key;
    key.vrf    = vrf;
    key.family = family;
    key.len    = LenWidth'(len);
    key.prefix = prefix_of(family, len, addr);
    return key;
  endfunction

  function automatic logic trie_command(input gbl_opcode_e op);
    return op inside {OpRouteAdd, OpRouteDelete, OpRouteModify, OpRoutePrune};
  endfunction

  // Route set of one key's path: present bit and index per length
  typedef struct {
    logic present[MaxLen+1];
    gbl_fwd_t fwd[MaxLen+1];
  } path_t;

  function automatic logic covers(input command_t c, input logic [VrfWidth-1:0] vrf,
                                  input logic family, input logic [AddrWidth-1:0] addr);
    return !c.noop && c.vrf == vrf && c.family == family &&
        prefix_of(family, c.len, c.addr) == prefix_of(family, c.len, addr);
  endfunction

  function automatic void apply(inout path_t path, input command_t c);
    unique case (c.op)
      OpRouteAdd:
      if (!path.present[c.len]) begin
        path.present[c.len] = 1'b1;
        path.fwd[c.len]     = c.fwd;
      end
      OpRouteDelete: path.present[c.len] = 1'b0;
      OpRouteModify: if (path.present[c.len]) path.fwd[c.len] = c.fwd;
      default: for (int unsigned len = c.len; len <= MaxLen; len++) path.present[len] = 1'b0;
    endcase
  endfunction

  function automatic match_t longest(input path_t path, input logic family);
    match_t match;
    match = '{hit: 1'b0, len: 0, fwd: '0};
    for (int unsigned len = 0; len <= family_len(family); len++) begin
      if (path.present[len]) match = '{hit: 1'b1, len: len, fwd: path.fwd[len]};
    end
    return match;
  endfunction

  // Longest match after command `at`: completed commands after it are undone,
  // and commands still open are applied as if they succeed
  function automatic match_t match_at(input lookup_t lk, input int unsigned at);
    path_t path;
    route_key_t key;
    for (int unsigned len = 0; len <= MaxLen; len++) begin
      path.present[len] = 1'b0;
      path.fwd[len]     = '0;
      if (len <= family_len(lk.family)) begin
        key = key_of(lk.vrf, lk.family, len, lk.addr);
        if (routes.exists(key)) begin
          path.present[len] = 1'b1;
          path.fwd[len]     = routes[key];
        end
      end
    end
    for (int unsigned idx = completed; idx > at; idx--) begin
      for (int change = commands[idx].changed.size() - 1; change >= 0; change--) begin
        key = commands[idx].changed[change];
        if (key.vrf == lk.vrf && key.family == lk.family && key.prefix == prefix_of(
                lk.family, key.len, lk.addr
            )) begin
          path.present[key.len] = commands[idx].had[change];
          path.fwd[key.len]     = commands[idx].was[change];
        end
      end
    end
    for (int unsigned idx = completed + 1; idx <= at; idx++) begin
      if (covers(commands[idx], lk.vrf, lk.family, lk.addr)) apply(path, commands[idx]);
    end
    return longest(path, lk.family);
  endfunction

  // A completed command with status ok changes the route set
  function automatic void complete(input int unsigned idx);
    command_t   c;
    route_key_t key;
    route_key_t doomed[$];
    c = commands[idx];
    if (c.noop) return;
    key = key_of(c.vrf, c.family, c.len, c.addr);
    if (c.op == OpRoutePrune) begin
      foreach (routes[route]) begin
        if (route.vrf == c.vrf && route.family == c.family && 32'(route.len) >= c.len && prefix_of(
                c.family, c.len, route.prefix
            ) == key.prefix) begin
          doomed.push_back(route);
        end
      end
    end else begin
      doomed.push_back(key);
    end
    foreach (doomed[i]) begin
      commands[idx].changed.push_back(doomed[i]);
      commands[idx].had.push_back(routes.exists(doomed[i]));
      commands[idx].was.push_back(routes.exists(doomed[i]) ? routes[doomed[i]] : '0);
      unique case (c.op)
        OpRouteAdd, OpRouteModify: routes[doomed[i]] = c.fwd;
        default: routes.delete(doomed[i]);
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands, completions, drain marks and lookups
  // ---------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routes.delete();
      commands.delete();
      lookups.delete();
      marks.delete();
      mark_valid.delete();
      accepted  = 0;
      completed = 0;
      done      = 0;
      raw_seen  = 1'b0;
      mismatch  = 1'b0;
    end else begin
      mismatch = 1'b0;
      // Completions whose mark has passed, in order
      while (mark_valid.size() > 0 && (!mark_valid[0] || gbl_mark_passed(
          retire_count_i, marks[0]
      ))) begin
        void'(mark_valid.pop_front());
        void'(marks.pop_front());
        done++;
      end
      for (int tbl = 32'(TblNode0); tbl <= 32'(TblResult); tbl++) begin
        if (raw_gnt_i[tbl] && raw_req_i[tbl].we) raw_seen = 1'b1;
      end
      if (cpl_valid_i && cpl_ready_i) begin
        completed++;
        if (commands.exists(completed) && cpl_i.status == StOk) complete(completed);
        marks.push_back(cpl_i.mark);
        mark_valid.push_back(cpl_i.mark_valid);
      end
      if (cmd_valid_i && cmd_ready_i) begin
        command_t c;
        accepted++;
        c.op = gbl_opcode_e'(cmd_i.hdr.opcode);
        c.vrf = cmd_i.hdr.arg[RouteArgVrfLsb+:VrfWidth];
        c.family = cmd_i.hdr.arg[RouteArgFamilyBit];
        c.len = 32'(cmd_i.hdr.arg[RouteArgLenLsb+:LenWidth]);
        c.addr = {cmd_i.payload[0], cmd_i.payload[1]};
        c.fwd = gbl_fwd_t'(cmd_i.payload[2][FwdWidth-1:0]);
        // A command out of range changes nothing
        c.noop = !trie_command(c.op) || c.len > family_len(c.family) || 32'(c.vrf) >= VrfCount;
        commands[accepted] = c;
      end

      // Lookups, checked as they leave the merge and recorded as they enter the walk
      if (res_valid_i && lookups.size() > 0) begin
        lookup_t lk;
        match_t got;
        logic check;
        logic ok;
        lk = lookups.pop_front();
        check = !raw_seen && res_ctx_i.reason != RsnParity && res_ctx_i.reason != RsnBadVrf
            && (res_ctx_i.match_src == SrcTrie
                || (res_ctx_i.match_src == SrcNone && res_ctx_i.reason == RsnNoRoute));
        got.hit = res_ctx_i.match_src == SrcTrie;
        got.len = got.hit ? 32'(res_ctx_i.match_len) : 0;
        got.fwd = got.hit ? res_ctx_i.fwd : '0;
        ok = 1'b0;
        if (check) begin
          for (int unsigned at = lk.done; at <= accepted; at++) begin
            match_t want;
            want = match_at(lk, at);
            if (want.hit == got.hit && want.len == got.len && want.fwd == got.fwd) ok = 1'b1;
          end
        end
        if (check && !ok) begin
          $display(
              "%m: lookup vrf %0d family %0d addr %h: trie match hit %0d /%0d fwd %h is none of the route sets after commands %0d to %0d",
              lk.vrf, lk.family, lk.addr, got.hit, got.len, got.fwd, lk.done, accepted);
          mismatch = 1'b1;
        end
      end
      if (lk_valid_i) begin
        lookups.push_back('{vrf: lk_key_i.vrf, family: lk_key_i.family, addr: lk_key_i.dst_addr,
                          done: done});
      end
    end
  end

  // The lookup's details are printed in the clock it leaves the merge
  a_old_or_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mismatch);

endmodule

bind gbl_top gbl_route_commit_chk u_route_commit_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .cmd_valid_i   (cmd_route_valid),
    .cmd_ready_i   (route_cmd_ready),
    .cmd_i         (cmd_eng_cmd),
    .cpl_valid_i   (route_cpl_valid),
    .cpl_ready_i   (cmd_route_cpl_ready),
    .cpl_i         (route_cpl),
    .retire_count_i(admit_cmd_retire_count),
    .lk_valid_i    (admit_lk_valid_c1),
    .lk_key_i      (admit_lk_key_c1),
    .res_valid_i   (merge_ovl_valid_c39),
    .res_ctx_i     (merge_ovl_ctx_c39),
    .raw_req_i     (cmd_tbl_raw_req),
    .raw_gnt_i     (tbl_cmd_raw_gnt)
);
