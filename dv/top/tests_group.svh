// Top-level group tests, included in tb_top

import gbl_ref_group_pkg::*;

gbl_ref_group_model gp_groups;
// Lookup model before the command in progress, and mixes of the two states' down bits
gbl_ref_model       gp_prev;
gbl_ref_model       gp_mix        [$];
bit                 gp_transition;
bit                 gp_raw_model;

// ---------------------------------------------------------------------------
// Traffic
// ---------------------------------------------------------------------------

// Pool keys are filtered to stamped buckets before each command, fixed keys never are
typedef enum int {
  GpTrafficOff,
  GpTrafficRoutes,
  GpTrafficPool,
  GpTrafficFixed
} gp_traffic_e;

typedef struct {
  int unsigned vrf;
  bit          family;
  int unsigned len;
  bit [127:0]  prefix;
} gp_route_t;

gp_traffic_e gp_traffic_mode;
gp_route_t   gp_routes       [$];
gbl_key_t    gp_pool         [$];
int unsigned gp_pool_next;
bit          gp_pool_cyclic;
// Buckets stamped since the activity time last stopped, per level
bit          gp_hot          [2] [int];
// Random keys sent while exploring, kept for the pool
bit          gp_track;
gbl_key_t    gp_explored     [$];
// Extra keys the test queues itself, sent first
gbl_key_t    gp_extra        [$];
string       gp_extra_label;
longint      gp_keys_sent;

initial begin
  gp_traffic_mode = GpTrafficOff;
  gp_transition = 1'b0;
  gp_track = 1'b0;
  gp_pool_next = 0;
  gp_pool_cyclic = 1'b0;
  gp_keys_sent = 0;
end

// Expected results of a key: the current state, and across a change also the
// state before it and the two mixes of down bits
function automatic void gp_expect(tb_lookup item, bit only_new = 1'b0);
  gbl_result_t care;
  item.add_expect(lk_model.predict(item.key, lk_live));
  care = lk_model.last_care;
  if (gp_transition && !only_new) begin
    item.add_expect(gp_prev.predict(item.key, lk_live));
    care &= gp_prev.last_care;
  end
  if (gp_transition) begin
    foreach (gp_mix[i]) begin
      item.add_expect(gp_mix[i].predict(item.key, lk_live));
      care &= gp_mix[i].last_care;
    end
  end
  item.mask &= care;
endfunction

// Mostly routes to valid groups, so most keys forward
function automatic gbl_key_t gp_route_key();
  gp_route_t route;
  gbl_ref_route_t found;
  gbl_match_src_e source;
  gbl_group_t group;
  for (int tries = 0; tries < 8; tries++) begin
    route = gp_routes[$urandom_range(gp_routes.size()-1)];
    if ($urandom_range(7) == 0) break;
    void'(lk_model.longest_match(route.vrf, route.family, route.prefix, found, source));
    group = lk_model.group_at((found.fwd.type_sel == FwdOverlay) ? LvlOverlay : LvlUnderlay,
                              found.fwd.index);
    if (group.valid) break;
  end
  return lk_key(route.vrf, route.family, lk_inside(route.family, route.len, route.prefix));
endfunction

function automatic bit gp_send_next();
  gbl_key_t key;
  tb_lookup item;
  string    label;
  label = "traffic";
  if (gp_extra.size() == 0 && gp_traffic_mode == GpTrafficOff) return 1'b0;
  // An empty pool sends nothing rather than a key that could wake an idle bucket
  if (gp_extra.size() == 0 && gp_traffic_mode inside {GpTrafficPool, GpTrafficFixed} &&
      gp_pool.size() == 0)
    return 1'b0;
  if (gp_extra.size() != 0) begin
    key   = gp_extra.pop_front();
    label = gp_extra_label;
  end else if (gp_traffic_mode inside {GpTrafficPool, GpTrafficFixed} && gp_pool.size() != 0) begin
    if (gp_pool_cyclic) begin
      if (gp_pool_next >= gp_pool.size()) gp_pool_next = 0;
      key = gp_pool[gp_pool_next++];
    end else begin
      key = gp_pool[$urandom_range(gp_pool.size()-1)];
    end
    label = "pool";
  end else begin
    key = gp_route_key();
    if (gp_track) gp_explored.push_back(key);
  end
  key.key_id = KeyIdWidth'(lk_key_id++);
  item = key_send(key);
  item.label = label;
  gp_expect(item);
  gp_keys_sent++;
  return 1'b1;
endfunction

// Keeps a few keys queued, so the port takes one whenever it is ready
initial begin : gp_traffic_process
  seed_process(41);
  forever begin
    @(posedge clk_i);
    while (key_q.size() < 4) begin
      if (!gp_send_next()) break;
    end
  end
end

// Keys already queued or in flight may see the new state as well
function automatic void gp_begin_transition();
  gp_transition = 1'b1;
  foreach (key_q[i]) if (key_q[i].has_expect) gp_expect(key_q[i], 1'b1);
  foreach (flight_q[i]) if (flight_q[i].has_expect) gp_expect(flight_q[i], 1'b1);
endfunction

function automatic void gp_end_transition();
  gp_transition = 1'b0;
  gp_mix.delete();
endfunction

// Buckets a key reads in one state are hot when stamped since the time stopped
function automatic bit gp_path_hot(gbl_ref_model model, gbl_key_t key);
  int overlay_bucket;
  int underlay_group;
  int underlay_bucket;
  grp_path(model, key, overlay_bucket, underlay_group, underlay_bucket);
  if (overlay_bucket >= 0 && !gp_hot[LvlOverlay].exists(overlay_bucket)) return 1'b0;
  if (underlay_bucket >= 0 && !gp_hot[LvlUnderlay].exists(underlay_bucket)) return 1'b0;
  return 1'b1;
endfunction

function automatic void gp_mark_hot(gbl_key_t key);
  int overlay_bucket;
  int underlay_group;
  int underlay_bucket;
  grp_path(lk_model, key, overlay_bucket, underlay_group, underlay_bucket);
  if (overlay_bucket >= 0) gp_hot[LvlOverlay][overlay_bucket] = 1'b1;
  if (underlay_bucket >= 0) gp_hot[LvlUnderlay][underlay_bucket] = 1'b1;
endfunction

// Pool keys that could reach a bucket not yet stamped leave the pool
function automatic void gp_filter_pool();
  gbl_key_t kept[$];
  foreach (gp_pool[i]) begin
    if (!gp_path_hot(lk_model, gp_pool[i])) continue;
    if (gp_transition && !gp_path_hot(gp_prev, gp_pool[i])) continue;
    if (gp_transition) begin
      if (gp_mix.size() != 0 && !gp_path_hot(gp_mix[0], gp_pool[i])) continue;
      if (gp_mix.size() > 1 && !gp_path_hot(gp_mix[1], gp_pool[i])) continue;
    end
    kept.push_back(gp_pool[i]);
  end
  gp_pool = kept;
endfunction

function automatic bit [PortCount-1:0] gp_all_live();
  return '1;
endfunction

// ---------------------------------------------------------------------------
// Service process
// ---------------------------------------------------------------------------

// As in the lookup tests, the long bodies run in one process and the tests post requests
typedef enum int {
  GpServeCommand,
  GpServeRead,
  GpServeCheck,
  GpServeSettle,
  GpServeRawTimed,
  GpServeBurst,
  GpServeStream,
  GpServePace
} gp_serve_e;

typedef enum int {
  GpCreate,
  GpDelete,
  GpAdd,
  GpRemove,
  GpWeight,
  GpSwap
} gp_op_e;

gp_serve_e       gp_serve_op;
int              gp_serve_requests;
int              gp_serve_done;
string           gp_error_q         [$];

// Command request
gp_op_e          gp_op;
int unsigned     gp_level;
int unsigned     gp_index;
int unsigned     gp_slot;
int unsigned     gp_target;
int unsigned     gp_weight;
int unsigned     gp_base;
int unsigned     gp_member_base;
int unsigned     gp_limit;
int unsigned     gp_log2;
int unsigned     gp_hash;
bit              gp_resilient;
string           gp_what;
grp_status_set_t gp_allowed;
gbl_status_e     gp_status;
longint          gp_clocks;
gbl_ref_group    gp_before;
// Group of the last command, which gp_before belongs to
int unsigned     gp_before_level;
int unsigned     gp_before_index;

// Reads
int unsigned     gp_read_table;
int unsigned     gp_read_rows       [$];
word_t           gp_read_words      [$];
bit              gp_read_ok;

// Settling
int              gp_settle_remove;
longint          gp_settle_wait;
int              gp_settle_tries;
bit              gp_settled;

// Counts
int              gp_cmd_count       [int][int];
int              gp_property_remove;
int              gp_property_add;
int              gp_checked_buckets;

initial begin : gp_server
  gp_serve_requests = 0;
  gp_serve_done = 0;
  forever begin
    wait (gp_serve_requests != gp_serve_done);
    case (gp_serve_op)
      GpServeCommand: gp_command_body();
      GpServeRead: gp_read_body();
      GpServeCheck: gp_check_body();
      GpServeSettle: gp_settle_body();
      GpServeBurst: gp_burst_body();
      GpServeStream: gp_stream_body();
      GpServePace: gp_pace_body();
      default: gp_raw_timed_body();
    endcase
    gp_serve_done++;
  end
end

always @(posedge clk_i) begin : gp_error_drain
  if (gp_error_q.size() != 0) tb_error(gp_error_q.pop_front());
end

function automatic void gp_fail(string message);
  gp_error_q.push_back(message);
endfunction

function automatic void gp_check(bit condition, string message);
  if (!condition) gp_error_q.push_back(message);
endfunction

task automatic gp_serve(input gp_serve_e op);
  gp_serve_op = op;
  gp_serve_requests++;
  wait (gp_serve_done == gp_serve_requests);
endtask

task automatic gp_flush_errors();
  while (gp_error_q.size() != 0 || lk_error_q.size() != 0) @(posedge clk_i);
endtask

// ---------------------------------------------------------------------------
// Commands with the model
// ---------------------------------------------------------------------------

function automatic string gp_op_name(gp_op_e op);
  case (op)
    GpCreate: return "create";
    GpDelete: return "delete";
    GpAdd: return "member add";
    GpRemove: return "member remove";
    GpWeight: return "member weight";
    default: return "swap";
  endcase
endfunction

function automatic grp_status_set_t gp_model_apply();
  case (gp_op)
    GpCreate:
    return gp_groups.create(
        gp_level, gp_index, gp_base, gp_member_base, gp_limit, gp_log2, gp_hash, gp_resilient
    );
    GpDelete: return gp_groups.delete(gp_level, gp_index);
    GpAdd: return gp_groups.add(gp_level, gp_index, gp_slot, gp_target, gp_weight);
    GpRemove: return gp_groups.remove(gp_level, gp_index, gp_slot);
    GpWeight: return gp_groups.weight(gp_level, gp_index, gp_slot, gp_weight);
    default: return gp_groups.swap(gp_level, gp_index, gp_base, gp_log2);
  endcase
endfunction

// Down bits that differ between the two states give two mixed states
function automatic void gp_make_mixes();
  gbl_ref_model mix;
  bit differ;
  differ = 1'b0;
  foreach (lk_model.down[g])
  if (lk_model.down[g] != (gp_prev.down.exists(g) && gp_prev.down[g])) differ = 1'b1;
  foreach (gp_prev.down[g])
  if (gp_prev.down[g] != (lk_model.down.exists(g) && lk_model.down[g])) differ = 1'b1;
  if (!differ) return;
  mix = grp_model_copy(lk_model);
  mix.down = gp_prev.down;
  gp_mix.push_back(mix);
  mix = grp_model_copy(gp_prev);
  mix.down = lk_model.down;
  gp_mix.push_back(mix);
endfunction

// A member command that reads a bucket with bad parity completes with status
// parity, having changed its group as for ok. The model applies the command
// and lists the outcomes over the bad rows it may leave unread, so the
// statuses allowed follow from the rows each outcome reads.
function automatic grp_status_set_t gp_outcome_statuses();
  grp_status_set_t allowed;
  if (gp_groups.outcomes.size() == 0) return grp_only(StOk);
  allowed = '0;
  foreach (gp_groups.outcomes[i])
  allowed |= grp_only((gp_groups.outcomes[i].read_rows.size() != 0) ? StParity : StOk);
  return allowed;
endfunction

// Only the outcomes that agree with the status stay, the first of them taken.
// Every outcome the model gave is kept aside for the tests to look at.
gbl_ref_group_outcome gp_all_outcomes[$];

function automatic void gp_keep_outcomes(input gbl_status_e status);
  gbl_ref_group_outcome kept[$];
  gp_all_outcomes = gp_groups.outcomes;
  if (gp_groups.outcomes.size() == 0) return;
  foreach (gp_groups.outcomes[i])
  if ((gp_groups.outcomes[i].read_rows.size() != 0) == (status == StParity))
    kept.push_back(gp_groups.outcomes[i]);
  if (kept.size() == 0) return;
  gp_groups.outcomes = kept;
  gp_groups.take_outcome(0);
  gp_groups.publish(gp_groups.outcome_level, gp_groups.outcome_index);
endfunction

// Clocks a group command may take before the bench calls it stalled
localparam longint GpCommandWait = 2_000_000;

task automatic gp_command_body();
  tb_cpl               packet;
  logic         [63:0] payload[$];
  logic         [63:0] beat;
  logic         [ 7:0] opcode;
  logic         [ 7:0] tag;
  gbl_ref_group        group;
  bit                  ok;

  group = gp_groups.get(gp_level, gp_index);
  gp_before = (group == null) ? null : group.clone();
  gp_before_level = gp_level;
  gp_before_index = gp_index;
  gp_prev = grp_model_copy(lk_model);
  gp_allowed = gp_model_apply();
  ok = gp_allowed == grp_only(StOk);
  if (ok) gp_allowed = gp_outcome_statuses();
  if (ok) begin
    gp_groups.publish(gp_level, gp_index);
    gp_make_mixes();
    gp_begin_transition();
    // Pool keys that could reach an unstamped bucket in either state leave before the command
    if (gp_traffic_mode == GpTrafficPool) begin
      gp_filter_pool();
      repeat (80) @(posedge clk_i);
    end
  end

  beat = '0;
  case (gp_op)
    GpCreate: begin
      opcode = OpGroupCreate;
      beat[19:0] = 20'(gp_base);
      beat[39:20] = 20'(gp_member_base);
      beat[49:40] = 10'(gp_limit);
      beat[53:50] = 4'(gp_log2);
      beat[55:54] = 2'(gp_hash);
      beat[56] = gp_resilient;
    end
    GpDelete: opcode = OpGroupDelete;
    GpSwap: begin
      opcode = OpGroupSwap;
      beat[19:0] = 20'(gp_base);
      beat[23:20] = 4'(gp_log2);
    end
    default: begin
      opcode = (gp_op == GpAdd) ? OpMemberAdd : (gp_op == GpRemove) ? OpMemberRemove :
          OpMemberWeight;
      beat[15:0] = 16'(gp_target);
      beat[31:16] = 16'(gp_weight);
      beat[40:32] = 9'(gp_slot);
    end
  endcase
  if (gp_op != GpDelete) payload.push_back(beat);

  cmd_last_cycle_q.delete();
  if (gp_raw_model) begin
    gp_raw_model_body(ok);
  end else begin
    // Sent here rather than by cmd_run, whose wait is shorter than a large remove may take
    tag = next_tag();
    cmd_push(tb_header(opcode, tag, 1'b0, group_arg(gp_index, gp_level == LvlOverlay)), payload);
    cpl_get(packet, GpCommandWait);
    if (tb_util::cpl_mismatch(packet, opcode, tag) != "")
      gp_fail({gp_what, ": ", tb_util::cpl_mismatch(packet, opcode, tag)});
    gp_status = cpl_status(packet);
    gp_clocks = (packet != null && cmd_last_cycle_q.size() != 0) ?
        packet.cycle - cmd_last_cycle_q[0] : -1;
  end
  gp_end_transition();
  gp_keep_outcomes(gp_status);
  gp_cmd_count[int'(gp_op)][int'(gp_status)]++;
  if (!gp_allowed[gp_status[3:0]] || gp_status[7:4] != 0)
    gp_fail($sformatf(
            "%s: %s %s group %0d slot %0d completed with status %02h, the specification gives %s",
            gp_what,
            grp_level_name(
                gp_level
            ),
            gp_op_name(
                gp_op
            ),
            gp_index,
            gp_slot,
            gp_status,
            grp_status_text(
                gp_allowed
            )
            ));
  if (verbose)
    tb_info($sformatf(
            "%s: %s %s group %0d slot %0d status %02h in %0d clocks",
            gp_what,
            grp_level_name(
                gp_level
            ),
            gp_op_name(
                gp_op
            ),
            gp_index,
            gp_slot,
            gp_status,
            gp_clocks
            ));
endtask

// With +GP_RAW_MODEL the model's words go in by raw writes and group down
// commands in place of the group command, which checks the bench itself
// against the lookup path without the group engine. Member rows are
// then not checked.

task automatic gp_raw_model_body(input bit ok);
  gbl_ref_group group;
  int unsigned  table_id;
  gp_clocks = -1;
  gp_status = StOk;
  for (int s = 15; s >= 0; s--) if (gp_allowed[s]) gp_status = gbl_status_e'(s);
  if (!ok) return;
  group = gp_groups.get(gp_level, gp_index);
  table_id = grp_group_table(gp_level);
  if (group.valid) begin
    table_id = grp_bucket_table(gp_level);
    foreach (group.primary[b])
    lk_queue_raw(table_id, group.bucket_base + b, word_t'(gp_groups.bucket_of(group, b)),
                 RawParityCompute);
  end
  lk_queue_raw(grp_group_table(gp_level), gp_index, word_t'(gp_groups.entry_of(group)),
               RawParityCompute);
  if (gp_level == LvlUnderlay && lk_model.down.exists(
          gp_index
      ) && (!gp_prev.down.exists(
          gp_index
      ) || gp_prev.down[gp_index] != lk_model.down[gp_index]))
    lk_queue_down(gp_index, lk_model.down[gp_index]);
  lk_run_cmds_body("raw model");
endtask

// Test-side wrappers; every argument the operation does not use is ignored
task automatic gp_do(input gp_op_e op, input int unsigned level, input int unsigned index,
                     input int unsigned slot = 0, input int unsigned target = 0,
                     input int unsigned weight = 1, input string what = "command");
  gp_op = op;
  gp_level = level;
  gp_index = index;
  gp_slot = slot;
  gp_target = target;
  gp_weight = weight;
  gp_what = what;
  gp_serve(GpServeCommand);
endtask

task automatic gp_create(
    input int unsigned level, input int unsigned index, input int unsigned bucket_base,
    input int unsigned member_base, input int unsigned member_limit, input int unsigned log2_size,
    input int unsigned hash_sel, input bit resilient, input string what = "create");
  gp_base = bucket_base;
  gp_member_base = member_base;
  gp_limit = member_limit;
  gp_log2 = log2_size;
  gp_hash = hash_sel;
  gp_resilient = resilient;
  gp_do(GpCreate, level, index, 0, 0, 0, what);
endtask

task automatic gp_swap(input int unsigned level, input int unsigned index,
                       input int unsigned bucket_base, input int unsigned log2_size,
                       input string what = "swap");
  gp_base = bucket_base;
  gp_log2 = log2_size;
  gp_do(GpSwap, level, index, 0, 0, 0, what);
endtask

// ---------------------------------------------------------------------------
// Raw reads
// ---------------------------------------------------------------------------

// Up to 16 reads in flight, completions in order
task automatic gp_read_body();
  logic  [ 7:0] tag_q  [$];
  logic  [ 7:0] tag;
  logic  [63:0] payload[$];
  tb_cpl        packet;
  int           sent;
  int           done;
  gp_read_words.delete();
  gp_read_ok = 1'b1;
  sent = 0;
  done = 0;
  while (done < gp_read_rows.size()) begin
    while (sent < gp_read_rows.size() && sent - done < 16) begin
      tag = next_tag();
      cmd_push(tb_header(OpRawRead, tag, 1'b0, tb_raw_arg(gp_read_table, gp_read_rows[sent], 2'd0)),
               payload);
      tag_q.push_back(tag);
      sent++;
    end
    cpl_get(packet);
    tag = tag_q.pop_front();
    done++;
    if (packet == null) begin
      gp_fail($sformatf("raw reads of table %0d stalled", gp_read_table));
      gp_read_ok = 1'b0;
      cmd_q.delete();
      return;
    end
    if (packet.hdr.opcode != OpRawRead || packet.hdr.tag != tag || packet.hdr.status != StOk) begin
      gp_fail($sformatf(
              "raw read of table %0d row %0d: opcode %02h tag %02h status %02h",
              gp_read_table,
              gp_read_rows[done-1],
              packet.hdr.opcode,
              packet.hdr.tag,
              packet.hdr.status
              ));
      gp_read_ok = 1'b0;
    end
    gp_read_words.push_back(packet.word());
  end
endtask

task automatic gp_read(input int unsigned table_id, input int unsigned first,
                       input int unsigned count);
  gp_read_table = table_id;
  gp_read_rows.delete();
  for (int unsigned r = 0; r < count; r++) gp_read_rows.push_back(first + r);
  gp_serve(GpServeRead);
endtask

// One raw read at a time, each timed from its last command beat
longint gp_raw_worst;
longint gp_raw_count;

task automatic gp_raw_timed_body();
  tb_cpl         packet;
  logic   [63:0] payload [$];
  longint        latency;
  cmd_last_cycle_q.delete();
  cmd_run(OpRawRead, tb_raw_arg(gp_read_table, gp_read_rows[0], 2'd0), payload, 1'b0, packet);
  if (packet == null || cmd_last_cycle_q.size() == 0) begin
    gp_fail($sformatf("timed raw read of table %0d got no completion", gp_read_table));
    return;
  end
  gp_check(packet.hdr.status == StOk, $sformatf(
           "timed raw read of table %0d row %0d: status %02h",
           gp_read_table,
           gp_read_rows[0],
           packet.hdr.status
           ));
  latency = packet.cycle - cmd_last_cycle_q[0];
  gp_raw_count++;
  if (latency > gp_raw_worst) gp_raw_worst = latency;
endtask

// ---------------------------------------------------------------------------
// Group checks against the model
// ---------------------------------------------------------------------------

// Words of one group as read: entry, member rows and buckets
word_t gp_entry_word;
word_t gp_member_words[$];
word_t gp_bucket_words[$];

task automatic gp_read_group(input int unsigned level, input int unsigned index,
                             input gbl_ref_group group);
  gp_read_table = grp_group_table(level);
  gp_read_rows  = '{index};
  gp_read_body();
  gp_entry_word = (gp_read_words.size() != 0) ? gp_read_words[0] : '0;
  gp_member_words.delete();
  gp_bucket_words.delete();
  if (!group.valid) return;
  if (gp_raw_model) begin
    gp_read_rows.delete();
    for (int unsigned s = 0; s < group.member_limit; s++) gp_read_rows.push_back(s);
    gp_member_words.delete();
    for (int unsigned s = 0; s < group.member_limit; s++)
    gp_member_words.push_back(word_t'(gp_groups.member_of(group, s
                              )) | (word_t'(^gp_groups.member_of(group, s)) << $bits(gbl_member_t
                              )));
  end else begin
    gp_read_table = grp_member_table(level);
    gp_read_rows.delete();
    for (int unsigned s = 0; s < group.member_limit; s++)
    gp_read_rows.push_back(group.member_base + s);
    gp_read_body();
    gp_member_words = gp_read_words;
  end
  gp_read_table = grp_bucket_table(level);
  gp_read_rows.delete();
  for (int unsigned b = 0; b < group.size(); b++) gp_read_rows.push_back(group.bucket_base + b);
  gp_read_body();
  gp_bucket_words = gp_read_words;
endtask

// Observed primaries and backups as member slots
function automatic void gp_observed(input gbl_ref_group group, ref int primary[$],
                                    ref int backup[$]);
  gbl_bucket_t bucket;
  primary.delete();
  backup.delete();
  foreach (gp_bucket_words[b]) begin
    bucket = gbl_bucket_t'(gp_bucket_words[b][$bits(gbl_bucket_t)-1:0]);
    primary.push_back(bucket.primary.valid ? int'(bucket.primary.slot) : NoSlot);
    backup.push_back(bucket.backup.valid ? int'(bucket.backup.slot) : NoSlot);
  end
endfunction

// Differences between the words read and one state of the group, at most a few reported
function automatic int gp_compare(input int unsigned level, input int unsigned index,
                                  input gbl_ref_group group, input bit report, input string what);
  int          errors;
  word_t       expected;
  word_t       mask;
  gbl_bucket_t bucket;
  gbl_member_t member;
  gbl_member_t member_mask;
  int unsigned width;
  errors = 0;

  // Entry: every field while valid, the valid bit alone after a delete
  width = gbl_table_width(TableIdWidth'(grp_group_table(level)));
  expected = word_t'(gp_groups.entry_of(group));
  mask = group.valid ? tb_width_mask(width - 1) : word_t'(1) << ($bits(gbl_group_t) - 1);
  if (((gp_entry_word ^ expected) & mask) != 0 || ^(gp_entry_word & tb_width_mask(
          width
      )) || (gp_entry_word & ~tb_width_mask(
          width
      )) != 0) begin
    errors++;
    if (report)
      gp_fail($sformatf(
              "%s: %s group %0d entry reads %014h, expected %014h under mask %014h with even parity",
              what,
              grp_level_name(
                  level
              ),
              index,
              gp_entry_word[63:0],
              expected[63:0],
              mask[63:0]
              ));
  end
  if (!group.valid) return errors;

  // Member rows, without the backup choice
  width = gbl_table_width(TableIdWidth'(grp_member_table(level)));
  member_mask = '1;
  member_mask.alt_valid = 1'b0;
  member_mask.alt_slot = '0;
  foreach (gp_member_words[s]) begin
    member = gp_groups.member_of(group, s);
    if (((gp_member_words[s] ^ word_t'(member)) & word_t'(member_mask)) != 0 ||
        ^(gp_member_words[s] & tb_width_mask(
            width
        )) || (gp_member_words[s] & ~tb_width_mask(
            width
        )) != 0) begin
      errors++;
      if (report && errors <= 4)
        gp_fail($sformatf(
                "%s: %s group %0d slot %0d row %0d reads %s, expected %s",
                what,
                grp_level_name(
                    level
                ),
                index,
                s,
                group.member_base + s,
                gp_member_text(
                    gbl_member_t'(gp_member_words[s][$bits(gbl_member_t)-1:0])
                ),
                gp_member_text(
                    member
                )
                ));
    end
  end

  // Buckets: every bit, a bucket without an owner being the empty word
  width = gbl_table_width(TableIdWidth'(grp_bucket_table(level)));
  foreach (gp_bucket_words[b]) begin
    bucket = gp_groups.bucket_of(group, b);
    mask   = tb_width_mask(width - 1);
    if (((gp_bucket_words[b] ^ word_t'(bucket)) & mask) != 0 ||
        ^(gp_bucket_words[b] & tb_width_mask(
            width
        )) || (gp_bucket_words[b] & ~tb_width_mask(
            width
        )) != 0) begin
      errors++;
      if (report && errors <= 6)
        gp_fail($sformatf(
                "%s: %s group %0d bucket %0d (row %0d) reads %s, expected %s",
                what,
                grp_level_name(
                    level
                ),
                index,
                b,
                group.bucket_base + b,
                gp_bucket_text(
                    gbl_bucket_t'(gp_bucket_words[b][$bits(gbl_bucket_t)-1:0])
                ),
                gp_bucket_text(
                    bucket
                )
                ));
    end
  end
  return errors;
endfunction

function automatic string gp_member_text(gbl_member_t member);
  return $sformatf(
      "{valid %0d target %0d weight %0d quota %0d count %0d}",
      member.valid,
      member.target,
      member.weight,
      member.quota,
      member.count
  );
endfunction

function automatic string gp_ref_text(gbl_member_ref_t value);
  if (!value.valid) return (value == '0) ? "none" : $sformatf("none(%0h)", value);
  return $sformatf("%0d:%0d", value.slot, value.target);
endfunction

function automatic string gp_bucket_text(gbl_bucket_t bucket);
  return
      $sformatf("{primary %s backup %s}", gp_ref_text(bucket.primary), gp_ref_text(bucket.backup));
endfunction

// The formal property on the words read: a remove changes no surviving
// member's bucket, an add changes only buckets without an owner, except that
// the aging scan may move idle buckets
function automatic void gp_property(input int unsigned level, input int unsigned index,
                                    input gbl_ref_group earlier, input bit aging,
                                    input string what);
  int          primary  [$];
  int          backup   [$];
  int unsigned read_rows[$];
  bit          idle;
  if (earlier == null || !earlier.valid) return;
  if (level != gp_before_level || index != gp_before_index) return;
  if (gp_op != GpRemove && gp_op != GpAdd) return;
  if (gp_status != StOk) return;
  if (gp_bucket_words.size() != earlier.size()) return;
  gp_observed(earlier, primary, backup);
  // A bucket read with bad parity is rebuilt whoever owned it
  gp_groups.read_rows(level, index, read_rows);
  foreach (primary[b]) begin
    if (earlier.bucket_base + b inside {read_rows}) continue;
    idle = aging && !gp_hot[level].exists(earlier.bucket_base + b);
    if (gp_op == GpRemove) begin
      gp_property_remove++;
      if (earlier.primary[b] != int'(gp_slot) && primary[b] != earlier.primary[b] && !idle)
        gp_fail($sformatf(
                "%s: property: removing slot %0d of %s group %0d moved bucket %0d from surviving slot %0d to %0d",
                what,
                gp_slot,
                grp_level_name(
                    level
                ),
                index,
                b,
                earlier.primary[b],
                primary[b]
                ));
      if (primary[b] == int'(gp_slot) || primary[b] >= 0 && backup[b] == int'(gp_slot))
        gp_fail($sformatf(
                "%s: property: bucket %0d of %s group %0d still names removed slot %0d",
                what,
                b,
                grp_level_name(
                    level
                ),
                index,
                gp_slot
                ));
    end else begin
      gp_property_add++;
      if (earlier.primary[b] >= 0 && primary[b] != earlier.primary[b] && !idle)
        gp_fail($sformatf(
                "%s: property: adding slot %0d to %s group %0d moved owned bucket %0d from slot %0d to %0d",
                what,
                gp_slot,
                grp_level_name(
                    level
                ),
                index,
                b,
                earlier.primary[b],
                primary[b]
                ));
    end
  end
endfunction

// A bucket row injected with bad parity must read back exactly as written,
// which is the model's word with the parity bit inverted. It then takes part
// in the comparison as the good word.
function automatic int gp_take_bad_rows(input int unsigned level, input int unsigned index,
                                        input gbl_ref_group group, input string what,
                                        input bit report = 1'b1);
  word_t       clean;
  word_t       stored;
  int unsigned width;
  int unsigned row;
  int          errors;
  errors = 0;
  width  = tb_table_width(grp_bucket_table(level));
  foreach (gp_bucket_words[b]) begin
    row = group.bucket_base + b;
    if (!gp_groups.bad_row(level, row)) continue;
    clean = tb_set_parity(word_t'(gp_groups.bucket_of(group, b)), width);
    stored = clean;
    stored[width-1] = ~stored[width-1];
    if (gp_bucket_words[b] === stored) begin
      gp_bucket_words[b] = clean;
      continue;
    end
    errors++;
    if (report)
      gp_fail($sformatf(
              "%s: %s group %0d bucket %0d (row %0d) holds %048h, the bad word written was %048h",
              what,
              grp_level_name(
                  level
              ),
              index,
              b,
              row,
              gp_bucket_words[b],
              stored
              ));
  end
  return errors;
endfunction

// Where the last member command on this group may have left a bad row
// unread, the model takes the outcome that the words read match, or the
// first for the report when none does
function automatic void gp_take_outcome(input int unsigned level, input int unsigned index);
  word_t        words  [$];
  gbl_ref_group group;
  int           errors;
  if (gp_groups.outcomes.size() < 2) return;
  if (level != gp_groups.outcome_level || index != gp_groups.outcome_index) return;
  words = gp_bucket_words;
  foreach (gp_groups.outcomes[i]) begin
    gp_groups.take_outcome(i);
    group  = gp_groups.get(level, index);
    errors = gp_take_bad_rows(level, index, group, gp_what, 1'b0);
    if (errors == 0) errors = gp_compare(level, index, group, 1'b0, gp_what);
    gp_bucket_words = words;
    if (errors == 0) break;
    if (i == gp_groups.outcomes.size() - 1) gp_groups.take_outcome(0);
  end
  gp_groups.publish(level, index);
  if (verbose)
    tb_info($sformatf(
            "%s: %s group %0d took outcome %0d of %0d of its last member command",
            gp_what,
            grp_level_name(
                level
            ),
            index,
            gp_groups.outcome_taken,
            gp_groups.outcomes.size()
            ));
endfunction

// Exact check with the scan stopped
task automatic gp_check_body();
  gbl_ref_group group;
  int           errors;
  group = gp_groups.get(gp_level, gp_index);
  if (group == null) return;
  gp_read_group(gp_level, gp_index, group);
  if (!gp_read_ok) return;
  if (group.valid) gp_take_outcome(gp_level, gp_index);
  if (group.valid) errors = gp_take_bad_rows(gp_level, gp_index, group, gp_what);
  errors = gp_compare(gp_level, gp_index, group, 1'b1, gp_what);
  gp_checked_buckets += gp_bucket_words.size();
  gp_property(gp_level, gp_index, gp_before, 1'b0, gp_what);
endtask

task automatic gp_check_group(input int unsigned level, input int unsigned index,
                              input string what);
  gp_level = level;
  gp_index = index;
  gp_what  = what;
  gp_serve(GpServeCheck);
endtask

// With the scan running: wait until the group matches one state it can
// settle in, then take that state
task automatic gp_settle_body();
  gbl_ref_group group;
  gbl_ref_group states [ $];
  gbl_ref_group chosen;
  bit           hot    [];
  int           errors;
  int           match;

  // A remove that met the scan starts from the state before it
  group = gp_groups.get(gp_level, gp_index);
  if (gp_settle_remove >= 0 && gp_before != null) group = gp_before;
  gp_settled = 1'b0;
  if (group == null) return;
  hot = new[group.valid ? group.size() : 0];
  foreach (hot[b]) hot[b] = gp_hot[gp_level].exists(group.bucket_base + b);
  if (group.valid) gp_groups.settle_states(gp_level, group, hot, gp_settle_remove, states);
  else states.push_back(group);

  for (int attempt = 0; attempt <= gp_settle_tries && !gp_settled; attempt++) begin
    repeat (gp_settle_wait) @(posedge clk_i);
    gp_read_group(gp_level, gp_index, group);
    if (!gp_read_ok) return;
    match = -1;
    foreach (states[i]) begin
      if (match < 0 && gp_compare(gp_level, gp_index, states[i], 1'b0, gp_what) == 0) match = i;
    end
    if (match >= 0) gp_settled = 1'b1;
  end
  if (!gp_settled) begin
    // Report against the state the scan reaches from bucket 0
    gp_fail($sformatf(
            "%s: %s group %0d matches none of the %0d states the aging scan can settle in",
            gp_what,
            grp_level_name(
                gp_level
            ),
            gp_index,
            states.size()
            ));
    errors = gp_compare(gp_level, gp_index, states[0], 1'b1, gp_what);
    return;
  end

  chosen = states[match].clone();
  gp_groups.put(gp_level, gp_index, chosen);
  gp_groups.publish(gp_level, gp_index);
  gp_checked_buckets += gp_bucket_words.size();
  if (verbose)
    tb_info($sformatf(
            "%s: %s group %0d settled in state %0d of %0d",
            gp_what,
            grp_level_name(
                gp_level
            ),
            gp_index,
            match,
            states.size()
            ));
endtask

// A generous length of one scan pass of a level under full load. How the scan
// finds the next valid group is not specified, so every group entry counts.
function automatic longint gp_pass_clocks(int unsigned level);
  longint total;
  gbl_ref_group group;
  total = 32 * longint'(grp_groups(level)) + 1000;
  for (int g = 0; g < int'(grp_groups(level)); g++) begin
    group = gp_groups.get(level, g);
    if (group != null && group.valid && group.resilient)
      total += 64 * longint'(group.size()) + 32 * longint'(group.member_limit);
  end
  return total;
endfunction

// Tries continue for at least three passes of the level
task automatic gp_settle(input int unsigned level, input int unsigned index, input string what,
                         input longint wait_clocks, input int tries = 8,
                         input int remove_slot = -1);
  gp_level = level;
  gp_index = index;
  gp_what = what;
  gp_settle_wait = wait_clocks;
  if (longint'(tries) * wait_clocks < 3 * gp_pass_clocks(level))
    tries = int'((3 * gp_pass_clocks(level) + wait_clocks - 1) / wait_clocks);
  gp_settle_tries  = tries;
  gp_settle_remove = remove_slot;
  gp_serve(GpServeSettle);
  // The property holds for the remove or add just before
  gp_property(level, index, gp_before, 1'b1, what);
endtask

// ---------------------------------------------------------------------------
// Set-up
// ---------------------------------------------------------------------------

// Next hops 1 to 96 on a dozen ports, so members often share a port
localparam int unsigned GpHops = 96;
localparam int unsigned GpPorts = 12;

function automatic int unsigned gp_port(int unsigned n);
  return (n * 7 + 3) % PortCount;
endfunction

function automatic void gp_setup();
  // Routes go in by route commands
  lk_setup();
  gp_raw_model = $test$plusargs("GP_RAW_MODEL");
  gp_groups = new(lk_model);
  if (grp_self_test(gp_groups) != "") gp_fail(grp_self_test(gp_groups));
  gp_hot[0].delete();
  gp_hot[1].delete();
  gp_pool.delete();
  gp_routes.delete();
  gp_explored.delete();
  gp_raw_worst = 0;
  gp_raw_count = 0;
  gp_property_remove = 0;
  gp_property_add = 0;
  gp_checked_buckets = 0;
  log_results = 1'b0;
  for (int n = 1; n <= int'(GpHops); n++) begin
    lk_model.nexthop[n] = lk_hop(gp_port($urandom_range(GpPorts - 1)), 20'h40000 + n, n % 16);
  end
endfunction

// IPv4 10.0.0.0 with L at bit 21 and g in bits 20:8, or IPv6 2001:db8:L:g::/64, names group g of level L
function automatic bit [127:0] gp_prefix(bit family, int unsigned level, int unsigned index);
  if (family == FamilyV4) return 128'((32'h0A00_0000 | (level << 21) | (index << 8)));
  return {16'h2001, 16'h0DB8, 16'(level), 16'(index), 64'h0};
endfunction

function automatic void gp_route(int unsigned level, int unsigned index, int unsigned vrf = 1);
  gp_route_t route;
  for (int f = 0; f < 2; f++) begin
    route.vrf = vrf;
    route.family = f[0];
    route.len = (f == 0) ? 24 : 64;
    route.prefix = gp_prefix(f[0], level, index);
    lk_model.add_route(vrf, f[0], route.len, route.prefix, lk_fwd(
                       (level == LvlOverlay) ? FwdOverlay : FwdUnderlay, index));
    gp_routes.push_back(route);
  end
endfunction

gbl_ref_route_t gp_route_scratch;
gbl_match_src_e gp_source_scratch;

// A key that reads the given bucket row of a group through its route
function automatic gbl_key_t gp_key_at(int unsigned level, int unsigned index, int unsigned bucket);
  gbl_key_t           key;
  bit          [31:0] crc32;
  bit          [15:0] crc16;
  gbl_bucket_t        found;
  int unsigned        at;
  gp_route_t          route;
  for (int tries = 0; tries < 200000; tries++) begin
    route = gp_routes[$urandom_range(gp_routes.size()-1)];
    key   = lk_key(route.vrf, route.family, lk_inside(route.family, route.len, route.prefix));
    if (lk_model.longest_match(
            key.vrf, key.family, key.dst_addr, gp_route_scratch, gp_source_scratch
        ) == 0)
      continue;
    if (gp_route_scratch.fwd.index != index ||
        gp_route_scratch.fwd.type_sel != ((level == LvlOverlay) ? FwdOverlay : FwdUnderlay))
      continue;
    lk_model.key_hash(key, crc32, crc16);
    void'(lk_model.group_stage(level, index, crc32, crc16, found, at));
    if (at == bucket) return key;
  end
  gp_fail($sformatf("no key found for bucket %0d of group %0d", bucket, index));
  return key;
endfunction

task automatic gp_traffic(input gp_traffic_e mode);
  gp_traffic_mode = mode;
endtask

// Stop the keys and let every result come back
task automatic gp_quiet();
  gp_traffic_mode = GpTrafficOff;
  while (gp_extra.size() != 0) @(posedge clk_i);
  lk_wait();
endtask

// Time stops one unit after the last hit, so every earlier stamp is old with IDLE_PERIOD 1
task automatic gp_freeze_time();
  gp_traffic_e mode;
  mode = gp_traffic_mode;
  gp_quiet();
  lk_reg_write(RegTimeTick, 32'd2);
  repeat (40) @(posedge clk_i);
  lk_reg_write(RegTimeTick, 32'd0);
  repeat (8) @(posedge clk_i);
  gp_hot[0].delete();
  gp_hot[1].delete();
  gp_pool.delete();
  gp_traffic_mode = mode;
endtask

// Random keys over the routes for a while, whose buckets then join the hot set
task automatic gp_explore(input int unsigned clocks);
  gp_explored.delete();
  gp_track = 1'b1;
  gp_traffic_mode = GpTrafficRoutes;
  repeat (clocks) @(posedge clk_i);
  gp_track = 1'b0;
  gp_traffic_mode = GpTrafficPool;
  repeat (120) @(posedge clk_i);
  foreach (gp_explored[i]) begin
    gp_mark_hot(gp_explored[i]);
    if (gp_pool.size() < 1500) gp_pool.push_back(gp_explored[i]);
  end
  gp_filter_pool();
endtask

localparam logic [11:0] RegAgingUnbalanced = 12'h0B0;

function automatic void gp_summary(string what);
  string line;
  line = "";
  foreach (gp_cmd_count[op, status]) begin
    line = {
      line, $sformatf(" %s/%02h:%0d", gp_op_name(gp_op_e'(op)), status, gp_cmd_count[op][status])
    };
  end
  $display("GROUP %s: commands%s", what, line);
  $display(
      "GROUP %s: %0d bucket words checked, property checks on %0d buckets after removes and %0d after adds, %0d keys sent",
      what, gp_checked_buckets, gp_property_remove, gp_property_add, gp_keys_sent);
  lk_outcomes();
endfunction

// ---------------------------------------------------------------------------
// Random operations
// ---------------------------------------------------------------------------

// Values of the 9-bit slot field
localparam int unsigned GpSlotCount = 512;

// Group indices in play per level, with the first and last of each
int unsigned gp_ids[2][$];

function automatic void gp_pick_ids();
  gp_ids[LvlUnderlay] = '{0, UnderlayGroups - 1};
  for (int g = 1; g < 12; g++) gp_ids[LvlUnderlay].push_back(g * (UnderlayGroups / 16) + g);
  gp_ids[LvlOverlay] = '{0, OverlayGroups - 1};
  for (int g = 1; g < 5; g++) gp_ids[LvlOverlay].push_back(g * (OverlayGroups / 8) + g);
endfunction

// A free bucket region and member region at this level, or none
function automatic bit gp_free_region(int unsigned level, int unsigned count, bit members,
                                      output int unsigned base);
  gbl_ref_group other;
  bit clash;
  int unsigned rows;
  rows = grp_buckets(level);
  for (int tries = 0; tries < 64; tries++) begin
    base = $urandom_range(rows - count);
    if ($urandom_range(1)) base = base & ~(count - 1);
    clash = 1'b0;
    foreach (gp_ids[level][i]) begin
      other = gp_groups.get(level, gp_ids[level][i]);
      if (other == null || !other.valid) continue;
      if (!members && grp_overlap(base, count, other.bucket_base, other.size())) clash = 1'b1;
      if (members && grp_overlap(base, count, other.member_base, other.member_limit)) clash = 1'b1;
    end
    if (!clash) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int gp_pick_valid(int unsigned level, bit want_valid);
  int unsigned picks[$];
  foreach (gp_ids[level][i]) begin
    if (gp_groups.is_valid(level, gp_ids[level][i]) == want_valid)
      picks.push_back(gp_ids[level][i]);
  end
  if (picks.size() == 0) return -1;
  return picks[$urandom_range(picks.size()-1)];
endfunction

function automatic int gp_pick_slot(gbl_ref_group group, bit want_valid);
  int picks[$];
  foreach (group.member[s]) if (group.member[s].valid == want_valid) picks.push_back(s);
  if (picks.size() == 0) return -1;
  return picks[$urandom_range(picks.size()-1)];
endfunction

function automatic int unsigned gp_pick_target(int unsigned level);
  int picks[$];
  if (level == LvlUnderlay) return 1 + $urandom_range(GpHops - 1);
  // Mostly underlay groups in play, some outside it
  if ($urandom_range(4) == 0) return $urandom_range(UnderlayGroups - 1);
  return gp_ids[LvlUnderlay][$urandom_range(gp_ids[LvlUnderlay].size()-1)];
endfunction

// Buckets of the valid resilient groups of a level, which one pass of the scan visits
function automatic int unsigned gp_scan_buckets(int unsigned level);
  int unsigned  total;
  gbl_ref_group group;
  total = 0;
  for (int g = 0; g < int'(grp_groups(level)); g++) begin
    group = gp_groups.get(level, g);
    if (group != null && group.valid && group.resilient) total += group.size();
  end
  return total;
endfunction

// Largest group in the random test
int unsigned gp_log2_max;

// One random command; aging keeps weights above zero and swaps to plain groups
task automatic gp_random_op(input bit aging, input string what);
  int           index;
  int           slot;
  int           level;
  int unsigned  pick;
  int unsigned  base;
  int unsigned  member_base;
  int unsigned  limit;
  int unsigned  log2;
  gbl_ref_group group;
  gbl_ref_group other;

  level = ($urandom_range(9) < 7) ? LvlUnderlay : LvlOverlay;
  pick  = $urandom_range(99);

  // Errors first, one cause each
  if (pick < 12) begin
    index = gp_pick_valid(level, 1'b1);
    case ($urandom_range(
        12
    ))
      0: begin
        // Group index out of range, each command; the large build's 4,096
        // underlay groups fill the 12-bit index field
        if (grp_groups(level) >= 4096) return;
        gp_base = 0;
        gp_member_base = 0;
        gp_limit = 1;
        gp_log2 = GroupLog2Min;
        gp_do(gp_op_e'($urandom_range(5)), level, grp_groups(level) + $urandom_range(
              4095 - grp_groups(level)), 0, 1, 1, what);
      end
      1: begin
        // Size out of range
        index = gp_pick_valid(level, 1'b0);
        if (index < 0) return;
        gp_create(level, index, 0, 0, 1, $urandom_range(1) ? GroupLog2Min - 1 : GroupLog2Max + 1, 0,
                  1'b1, what);
      end
      2: begin
        // Bucket region past the table
        index = gp_pick_valid(level, 1'b0);
        if (index < 0 || !gp_free_region(level, 4, 1'b1, member_base)) return;
        gp_create(level, index, grp_buckets(level) - 8, member_base, 4, GroupLog2Min, 0, 1'b1,
                  what);
      end
      3: begin
        // Member limit zero or above the build's members
        index = gp_pick_valid(level, 1'b0);
        if (index < 0 || !gp_free_region(level, 16, 1'b0, base)) return;
        if (!gp_free_region(level, MemberCount + 1, 1'b1, member_base)) return;
        gp_create(level, index, base, member_base, $urandom_range(1) ? 0 : MemberCount + 1,
                  GroupLog2Min, 0, 1'b1, what);
      end
      4: begin
        // Region overlapping a valid group, buckets or members
        if (index < 0) return;
        other = gp_groups.get(level, index);
        index = gp_pick_valid(level, 1'b0);
        if (index < 0) return;
        if ($urandom_range(1)) begin
          if (!gp_free_region(level, 4, 1'b1, member_base)) return;
          gp_create(level, index, other.bucket_base + $urandom_range(other.size() - 1), member_base,
                    4, GroupLog2Min, 0, 1'b1, what);
        end else begin
          if (!gp_free_region(level, 16, 1'b0, base)) return;
          gp_create(level, index, base, other.member_base + $urandom_range(other.member_limit - 1),
                    4, GroupLog2Min, 0, 1'b1, what);
        end
      end
      5: begin
        // Create on a valid group
        if (index < 0) return;
        other = gp_groups.get(level, index);
        gp_create(level, index, other.bucket_base, other.member_base, other.member_limit,
                  other.log2_size, other.hash_sel, other.resilient, what);
      end
      6: begin
        // Commands on a group that is not valid
        index = gp_pick_valid(level, 1'b0);
        if (index < 0) return;
        gp_base = 0;
        gp_log2 = GroupLog2Min;
        gp_do(gp_op_e'(1 + $urandom_range(4)), level, index, 0, 1, 1, what);
      end
      7: begin
        // Slot at or above the member limit, or a target out of range
        if (index < 0) return;
        group = gp_groups.get(level, index);
        // The slot field holds 0 to 511, so a full region has no slot past its limit
        if (($urandom_range(
                1
            ) || level == LvlUnderlay && NexthopCount >= 65536) && group.member_limit < GpSlotCount)
          gp_do(GpAdd, level, index, group.member_limit + $urandom_range(
                GpSlotCount - 1 - group.member_limit), 1, 1, what);
        else if (level == LvlUnderlay && NexthopCount >= 65536) return;
        else
          gp_do(GpAdd, level, index, 0, grp_targets(level) + $urandom_range(
                65535 - grp_targets(level)), 1, what);
      end
      8: begin
        // Add on a valid slot
        if (index < 0) return;
        slot = gp_pick_slot(gp_groups.get(level, index), 1'b1);
        if (slot < 0) return;
        gp_do(GpAdd, level, index, slot, gp_pick_target(level), 1, what);
      end
      9: begin
        // Remove or weight on a slot that is not valid, or past the limit
        if (index < 0) return;
        group = gp_groups.get(level, index);
        slot  = gp_pick_slot(group, 1'b0);
        if ($urandom_range(3) == 0 || slot < 0) slot = group.member_limit + $urandom_range(3);
        if (slot >= GpSlotCount) return;
        gp_do($urandom_range(1) ? GpRemove : GpWeight, level, index, slot, 0, 1, what);
      end
      10: begin
        // Swap out of the table, bad size, or over another group
        if (index < 0) return;
        case ($urandom_range(
            3
        ))
          0: gp_swap(level, index, grp_buckets(level) - 8, GroupLog2Min, what);
          1: gp_swap(level, index, 0, GroupLog2Max + 1, what);
          2: begin
            // Over the swapped group's own old region
            other = gp_groups.get(level, index);
            gp_swap(level, index, other.bucket_base + $urandom_range(other.size() - 1),
                    GroupLog2Min, what);
          end
          default: begin
            int other_index;
            other_index = gp_pick_valid(level, 1'b1);
            if (other_index < 0 || other_index == index) return;
            other = gp_groups.get(level, other_index);
            gp_swap(level, index, other.bucket_base, GroupLog2Min, what);
          end
        endcase
      end
      11: begin
        // Two causes at once: the earlier check decides
        case ($urandom_range(
            4
        ))
          0: begin
            // Existence before the size
            if (index < 0) return;
            other = gp_groups.get(level, index);
            gp_create(level, index, other.bucket_base, other.member_base, other.member_limit,
                      GroupLog2Max + 1, 0, 1'b1, what);
          end
          1: begin
            // Existence of the group before the slot and target
            index = gp_pick_valid(level, 1'b0);
            if (index < 0) return;
            gp_do(GpAdd, level, index, GpSlotCount - 1, grp_targets(level) % 65536, 1, what);
          end
          2: begin
            // Range of the target before the slot's existence
            if (index < 0 || level == LvlUnderlay && NexthopCount >= 65536) return;
            slot = gp_pick_slot(gp_groups.get(level, index), 1'b1);
            if (slot < 0) return;
            gp_do(GpAdd, level, index, slot, grp_targets(level) + $urandom_range(
                  65535 - grp_targets(level)), 1, what);
          end
          3: begin
            // Existence of the group before the new region
            index = gp_pick_valid(level, 1'b0);
            if (index < 0) return;
            gp_swap(level, index, grp_buckets(level) - 8, GroupLog2Max + 1, what);
          end
          default: begin
            // The group index before everything else
            if (grp_groups(level) >= 4096) return;
            gp_create(level, grp_groups(level) + $urandom_range(4095 - grp_groups(level)),
                      grp_buckets(level) - 8, 0, 0, GroupLog2Max + 1, 0, 1'b1, what);
          end
        endcase
      end
      default: begin
        // Delete of a group that is not valid
        index = gp_pick_valid(level, 1'b0);
        if (index < 0) return;
        gp_do(GpDelete, level, index, 0, 0, 0, what);
      end
    endcase
    return;
  end

  // Create, mostly where no group is valid
  if (pick < 27 || gp_pick_valid(level, 1'b1) < 0) begin
    index = gp_pick_valid(level, 1'b0);
    if (index < 0) return;
    log2  = GroupLog2Min + $urandom_range(gp_log2_max - GroupLog2Min);
    limit = ($urandom_range(9) == 0) ? MemberCount : 1 + $urandom_range(11);
    if (!gp_free_region(level, 1 << log2, 1'b0, base)) return;
    if (!gp_free_region(level, limit, 1'b1, member_base)) return;
    gp_create(level, index, base, member_base, limit, log2, $urandom_range(3),
              aging || $urandom_range(3) != 0, what);
    return;
  end

  index = gp_pick_valid(level, 1'b1);
  group = gp_groups.get(level, index);
  if (pick < 31) begin
    gp_do(GpDelete, level, index, 0, 0, 0, what);
  end else if (pick < 63) begin
    slot = gp_pick_slot(group, 1'b0);
    if (slot < 0) return;
    gp_do(GpAdd, level, index, slot, gp_pick_target(level), (!aging && $urandom_range(9
          ) == 0) ? 0 : 1 + $urandom_range(4), what);
  end else if (pick < 83) begin
    slot = gp_pick_slot(group, 1'b1);
    if (slot < 0) return;
    gp_do(GpRemove, level, index, slot, 0, 0, what);
  end else if (pick < 95) begin
    slot = gp_pick_slot(group, 1'b1);
    if (slot < 0) return;
    gp_do(GpWeight, level, index, slot, 0, (!aging && $urandom_range(7
          ) == 0) ? 0 : 1 + $urandom_range(6), what);
  end else begin
    if (aging && group.resilient) return;
    log2 = GroupLog2Min + $urandom_range(gp_log2_max - GroupLog2Min);
    // The new region stays clear of the old one as well
    for (int tries = 0; tries < 16; tries++) begin
      if (!gp_free_region(level, 1 << log2, 1'b0, base)) return;
      if (!grp_overlap(base, 1 << log2, group.bucket_base, group.size())) begin
        gp_swap(level, index, base, log2, what);
        return;
      end
    end
  end
endtask

// A group and two to four members, each checked as it goes
task automatic gp_warm_group(input int unsigned level, input int unsigned index, input bit aging);
  int unsigned base;
  int unsigned member_base;
  int unsigned log2;
  int unsigned limit;
  log2  = GroupLog2Min + $urandom_range(gp_log2_max - GroupLog2Min);
  limit = 4 + $urandom_range(8);
  if (!gp_free_region(level, 1 << log2, 1'b0, base)) return;
  if (!gp_free_region(level, limit, 1'b1, member_base)) return;
  gp_create(level, index, base, member_base, limit, log2, $urandom_range(3),
            aging || $urandom_range(3) != 0, "warm-up");
  if (aging) gp_settle(level, index, "warm-up", 300 + 16 * gp_scan_buckets(level), 16);
  else gp_check_group(level, index, "warm-up");
  for (int m = 0; m < 2 + int'($urandom_range(2)); m++) begin
    gp_do(GpAdd, level, index, $urandom_range(limit - 1), gp_pick_target(level), 1 + $urandom_range(
          3), "warm-up");
    if (gp_status != StOk) continue;
    if (aging) gp_settle(level, index, "warm-up", 300 + 16 * gp_scan_buckets(level), 16);
    else gp_check_group(level, index, "warm-up");
  end
  if (aging) gp_explore(100);
endtask

// Random commands on both levels under full lookup load. With aging on, the
// scan runs throughout, the activity time stands still with IDLE_PERIOD 1, and
// the keys come from a pool whose buckets are all stamped, so a bucket is idle
// exactly when no key has read it since the time stopped.
task automatic gp_random(input bit aging, input int unsigned commands);
  string what;
  int unsigned ports_down;
  logic [31:0] value;
  longint start;
  longint longest;

  gp_setup();
  gp_pick_ids();
  gp_log2_max = aging ? GroupLog2Min + 2 : GroupLog2Min + 4;
  if (!$value$plusargs("GP_COMMANDS=%d", commands)) commands = commands;
  for (int level = 0; level < 2; level++)
    foreach (gp_ids[level][i]) gp_route(level, gp_ids[level][i]);
  // A few indices out of range have routes too
  gp_route(LvlUnderlay, UnderlayGroups + 3);
  gp_route(LvlOverlay, OverlayGroups + 1);
  lk_load("group random");

  // Some ports down show the backups in the results; aging needs them up
  if (!aging) begin
    for (int p = 0; p < int'(GpPorts); p += 4) begin
      lk_live[gp_port(p)] = 1'b0;
      port_live_i[gp_port(p)] = 1'b0;
    end
  end
  repeat (24) @(posedge clk_i);

  if (aging) begin
    lk_reg_write(RegIdlePeriod, 32'd1);
    gp_freeze_time();
  end
  gp_traffic(aging ? GpTrafficPool : GpTrafficRoutes);
  if (aging) gp_explore(400);
  if (aging) lk_reg_write(RegAgingInterval, 32'd1);

  // Most groups start valid with a few members, the underlay level first
  for (int level = 0; level < 2; level++) begin
    foreach (gp_ids[level][i]) begin
      if ($urandom_range(9) < 3) continue;
      gp_warm_group(level, gp_ids[level][i], aging);
    end
  end

  start = cycle;
  for (int unsigned n = 0; n < commands; n++) begin
    what = $sformatf("command %0d", n);
    // A pick that sends no command leaves nothing to check
    gp_status = gbl_status_e'(8'hFF);
    gp_allowed = '0;
    gp_random_op(aging, what);
    if (gp_status != StOk || gp_allowed != grp_only(StOk)) continue;
    if (aging) begin
      gp_settle(gp_level, gp_index, what, 300 + 16 * gp_scan_buckets(gp_level), 16);
      gp_explore(150);
    end else begin
      gp_check_group(gp_level, gp_index, what);
    end
  end
  tb_info($sformatf("group random: %0d commands in %0d clocks", commands, cycle - start));

  // Every group in play once more at the end
  for (int level = 0; level < 2; level++) begin
    foreach (gp_ids[level][i]) begin
      if (gp_groups.get(level, gp_ids[level][i]) == null) continue;
      gp_before = null;
      if (aging) gp_settle(level, gp_ids[level][i], "final sweep", 100, 6);
      else gp_check_group(level, gp_ids[level][i], "final sweep");
    end
  end
  // Two more passes of each level end before the read; a deleted group no longer counts
  if (aging) begin
    longest = gp_pass_clocks(LvlUnderlay);
    if (gp_pass_clocks(LvlOverlay) > longest) longest = gp_pass_clocks(LvlOverlay);
    repeat (2 * longest) @(posedge clk_i);
    lk_reg_read(RegAgingUnbalanced, value);
    gp_check(value == gp_groups.unbalanced(), $sformatf(
             "AGING_UNBALANCED reads %0d, the model has %0d unbalanced groups",
             value,
             gp_groups.unbalanced()
             ));
  end
  gp_quiet();
  gp_check(gp_cmd_count.num() != 0, "no group command ran");
  gp_summary(aging ? "random with aging" : "random");
  gp_flush_errors();
endtask

task automatic test_group_random();
  gp_random(1'b0, 120);
endtask

task automatic test_group_random_aging();
  gp_random(1'b1, 60);
endtask

// ---------------------------------------------------------------------------
// Directed set-ups
// ---------------------------------------------------------------------------

// A key through the group's own route in VRF 1
function automatic gbl_key_t gp_group_key(int unsigned level, int unsigned index);
  bit family;
  family = $urandom_range(1);
  return lk_key(1, family, lk_inside(family, family ? 64 : 24, gp_prefix(family, level, index)));
endfunction

// One key for each of the given buckets of a group
function automatic void gp_keys_for(int unsigned level, int unsigned index, int unsigned buckets[$],
                                    ref gbl_key_t keys[$]);
  gbl_key_t           key;
  bit          [31:0] crc32;
  bit          [15:0] crc16;
  gbl_bucket_t        found;
  int unsigned        at;
  int unsigned        group_base;
  bit                 wanted     [int];
  bit                 have       [int];
  group_base = lk_model.group_at(level, index).bucket_base;
  foreach (buckets[i]) wanted[group_base+buckets[i]] = 1'b1;
  for (int tries = 0; tries < 400000 && have.num() < wanted.num(); tries++) begin
    key = gp_group_key(level, index);
    lk_model.key_hash(key, crc32, crc16);
    void'(lk_model.group_stage(level, index, crc32, crc16, found, at));
    if (!wanted.exists(at) || have.exists(at)) continue;
    have[at] = 1'b1;
    keys.push_back(key);
  end
  if (have.num() < wanted.num())
    gp_fail($sformatf(
            "found keys for %0d of %0d buckets of group %0d", have.num(), wanted.num(), index));
endfunction

// Liveness changes with no key in flight, as in the lookup tests
task automatic gp_set_port(input int unsigned port, input bit live);
  gp_traffic_e mode;
  mode = gp_traffic_mode;
  gp_quiet();
  lk_live[port] = live;
  port_live_i[port] = live;
  repeat (24) @(posedge clk_i);
  gp_traffic_mode = mode;
endtask

task automatic gp_run(input int unsigned clocks);
  repeat (clocks) @(posedge clk_i);
endtask

task automatic gp_nexthop(input int unsigned index, input gbl_nexthop_t hop);
  gp_traffic_e mode;
  mode = gp_traffic_mode;
  gp_quiet();
  nexthop_write_ok(index, hop);
  lk_model.nexthop[index] = hop;
  gp_traffic_mode = mode;
endtask

// A plain underlay group that carries the full load while the group under test is left alone
localparam int unsigned GpBackground = 7;

task automatic gp_background(input int unsigned bucket_base, input int unsigned member_base);
  gbl_key_t keys[$];
  gp_create(LvlUnderlay, GpBackground, bucket_base, member_base, 4, 6, 2, 1'b0, "background");
  for (int s = 0; s < 4; s++) gp_do(GpAdd, LvlUnderlay, GpBackground, s, 90 + s, 1, "background");
  for (int k = 0; k < 200; k++) gp_pool.push_back(gp_group_key(LvlUnderlay, GpBackground));
endtask

function automatic void gp_pool_background();
  gp_pool.delete();
  for (int k = 0; k < 200; k++) gp_pool.push_back(gp_group_key(LvlUnderlay, GpBackground));
endfunction

task automatic gp_require_count(input string what, input longint count, input longint least);
  gp_check(count >= least, $sformatf("%s: %0d, the test needs at least %0d", what, count, least));
endtask

// ---------------------------------------------------------------------------
// A group whose last live member dies
// ---------------------------------------------------------------------------

task automatic test_group_last_member();
  localparam int unsigned Und1 = 3;
  localparam int unsigned Und2 = 4;
  localparam int unsigned Ovl = 2;
  longint trapped;
  longint forwarded;

  gp_setup();
  lk_model.nexthop[1] = lk_hop(5, 20'h11111, 1);
  lk_model.nexthop[2] = lk_hop(9, 20'h22222, 2);
  lk_model.nexthop[3] = lk_hop(13, 20'h33333, 3);
  gp_route(LvlUnderlay, Und1);
  gp_route(LvlOverlay, Ovl);
  lk_load("last member");
  // A member of weight zero goes in first, so the owner's buckets take it as their backup
  gp_create(LvlUnderlay, Und1, 0, 0, 4, 5, 0, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Und1, 1, 2, 0);
  gp_do(GpAdd, LvlUnderlay, Und1, 0, 1, 1);
  gp_do(GpWeight, LvlUnderlay, Und1, 1, 0, 1);
  gp_create(LvlUnderlay, Und2, 64, 8, 4, 4, 1, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Und2, 0, 3, 1);
  gp_create(LvlOverlay, Ovl, 0, 0, 4, 5, 2, 1'b1);
  gp_do(GpAdd, LvlOverlay, Ovl, 1, Und2, 0);
  gp_do(GpAdd, LvlOverlay, Ovl, 0, Und1, 1);
  gp_do(GpWeight, LvlOverlay, Ovl, 1, 0, 1);
  gp_check_group(LvlUnderlay, Und1, "last member");
  gp_check_group(LvlUnderlay, Und2, "last member");
  gp_check_group(LvlOverlay, Ovl, "last member");

  // Liveness falls on one member's port, then on the other's
  gp_traffic(GpTrafficRoutes);
  gp_run(1500);
  gp_set_port(5, 1'b0);
  gp_run(1500);
  trapped = tb_reason_count[RsnNoMember];
  gp_set_port(9, 1'b0);
  gp_run(1500);
  gp_quiet();
  gp_require_count("results trapped with no member while both ports are down",
                   tb_reason_count[RsnNoMember] - trapped, 300);
  gp_require_count("results on a backup with one port down", tb_backup_count, 100);
  gp_set_port(5, 1'b1);
  gp_set_port(9, 1'b1);

  // The last member's remove sets the down bit, so overlay flows take the backup group
  gp_traffic(GpTrafficRoutes);
  gp_run(800);
  gp_do(GpRemove, LvlUnderlay, Und1, 0, 0, 0, "remove first");
  gp_check_group(LvlUnderlay, Und1, "remove first");
  gp_do(GpRemove, LvlUnderlay, Und1, 1, 0, 0, "remove last");
  gp_check(lk_model.down.exists(Und1) && lk_model.down[Und1], "model: down bit not set");
  gp_check_group(LvlUnderlay, Und1, "remove last");
  forwarded = tb_reason_count[RsnNone];
  trapped   = tb_reason_count[RsnNoMember];
  gp_run(2000);
  gp_require_count("overlay results forwarded with the first group emptied",
                   tb_reason_count[RsnNone] - forwarded, 400);
  gp_require_count("underlay results trapped with the group emptied",
                   tb_reason_count[RsnNoMember] - trapped, 200);

  // A member added to the empty group clears the down bit again
  gp_do(GpAdd, LvlUnderlay, Und1, 2, 2, 1, "refill");
  gp_check_group(LvlUnderlay, Und1, "refill");
  gp_run(1500);
  gp_quiet();
  gp_summary("last member");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// A weight increase with too few idle buckets
// ---------------------------------------------------------------------------

task automatic test_group_weight_few_idle();
  localparam int unsigned Group = 5;
  int unsigned hot_buckets[$];
  int unsigned keep[$];
  gbl_key_t keys[$];
  gbl_key_t keep_keys[$];
  gbl_ref_group group;
  logic [31:0] value;
  int moved;

  gp_setup();
  gp_route(LvlUnderlay, Group);
  lk_load("few idle");
  gp_create(LvlUnderlay, Group, 100, 50, 4, 6, 3, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Group, 0, 1, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 0);
  gp_check_group(LvlUnderlay, Group, "few idle set-up");

  // Flows keep 56 of the 64 buckets busy
  for (int b = 0; b < 64; b++) hot_buckets.push_back(b);
  hot_buckets.shuffle();
  hot_buckets = hot_buckets[0:55];
  gp_keys_for(LvlUnderlay, Group, hot_buckets, keys);
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  gp_pool = keys;
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficPool);
  gp_run(400);
  foreach (keys[i]) gp_mark_hot(keys[i]);
  lk_reg_write(RegAgingInterval, 32'd1);

  // Quotas 16 and 48: the first member is 48 over, with 8 idle buckets
  gp_do(GpWeight, LvlUnderlay, Group, 1, 0, 3, "weight 0 to 3");
  gp_settle(LvlUnderlay, Group, "too few idle", 3000, 8);
  group = gp_groups.get(LvlUnderlay, Group);
  moved = group.member[1].count;
  gp_check(moved == 8, $sformatf("few idle: %0d buckets moved, 8 were idle", moved));
  gp_run(2 * gp_pass_clocks(LvlUnderlay));
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == 1, $sformatf("few idle: AGING_UNBALANCED reads %0d, expected 1", value));

  // Keys leave all but 16 buckets, the time moves on, and the rest go idle
  lk_reg_write(RegAgingInterval, 32'd0);
  keep_keys = keys[0:15];
  gp_pool   = keep_keys;
  gp_run(200);
  lk_reg_write(RegTimeTick, 32'd2);
  gp_run(40);
  lk_reg_write(RegTimeTick, 32'd0);
  gp_run(200);
  gp_hot[LvlUnderlay].delete();
  foreach (keep_keys[i]) gp_mark_hot(keep_keys[i]);
  lk_reg_write(RegAgingInterval, 32'd1);
  gp_before = null;
  gp_settle(LvlUnderlay, Group, "more idle", 3000, 8);
  group = gp_groups.get(LvlUnderlay, Group);
  gp_check(group.member[1].count == 48 && group.member[0].count == 16, $sformatf(
           "more idle: counts %0d and %0d, expected 16 and 48",
           group.member[0].count,
           group.member[1].count
           ));
  gp_run(2 * gp_pass_clocks(LvlUnderlay));
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == 0, $sformatf("more idle: AGING_UNBALANCED reads %0d, expected 0", value));
  gp_quiet();
  gp_summary("few idle");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Backups on the primary's port, repaired by the scan
// ---------------------------------------------------------------------------

task automatic test_group_backup_port();
  localparam int unsigned Group = 9;
  localparam int unsigned PortShared = 5;
  gbl_key_t keys[$];
  gbl_key_t background[$];
  gbl_ref_group group;
  longint backups;
  longint trapped;

  gp_setup();
  lk_model.nexthop[1] = lk_hop(PortShared, 20'h10001, 1);
  lk_model.nexthop[2] = lk_hop(PortShared, 20'h10002, 2);
  lk_model.nexthop[3] = lk_hop(9, 20'h10003, 3);
  lk_model.nexthop[4] = lk_hop(13, 20'h10004, 4);
  for (int n = 90; n < 94; n++) lk_model.nexthop[n] = lk_hop(30 + n % 4, 20'h20000 + n, 0);
  gp_route(LvlUnderlay, Group);
  gp_route(LvlUnderlay, GpBackground);
  lk_load("backup port");
  gp_background(1000, 200);
  background = gp_pool;

  // The owner arrives while only a member on its own port exists
  gp_create(LvlUnderlay, Group, 0, 0, 4, 4, 0, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 0);
  gp_do(GpAdd, LvlUnderlay, Group, 0, 1, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 2, 3, 0);
  gp_do(GpAdd, LvlUnderlay, Group, 3, 4, 0);
  gp_check_group(LvlUnderlay, Group, "backup on the same port");
  for (int k = 0; k < 64; k++) keys.push_back(gp_group_key(LvlUnderlay, Group));

  // Before the scan: the shared port falls and the group's flows trap
  gp_traffic(GpTrafficPool);
  gp_set_port(PortShared, 1'b0);
  gp_pool = keys;
  trapped = tb_reason_count[RsnNoMember];
  gp_run(600);
  gp_require_count("flows trapped with primary and backup on the fallen port",
                   tb_reason_count[RsnNoMember] - trapped, 200);
  gp_pool = background;
  gp_set_port(PortShared, 1'b1);

  // The scan moves every backup to the member on another port
  lk_reg_write(RegAgingInterval, 32'd1);
  gp_settle(LvlUnderlay, Group, "scan repairs the backup", 800, 8);
  gp_set_port(PortShared, 1'b0);
  gp_pool = keys;
  backups = tb_backup_count;
  gp_run(600);
  gp_require_count("flows on the backup after the repair", tb_backup_count - backups, 200);
  gp_pool = background;
  gp_set_port(PortShared, 1'b1);

  // A next-hop write puts the backup on the primary's port, and the scan repairs it again
  gp_nexthop(3, lk_hop(PortShared, 20'h10003, 3));
  gp_settle(LvlUnderlay, Group, "repair after a next-hop write", 800, 8);
  group = gp_groups.get(LvlUnderlay, Group);
  gp_check(group.backup[0] == 3, $sformatf(
           "model: backup slot %0d after the next-hop write, expected 3", group.backup[0]));
  gp_set_port(PortShared, 1'b0);
  gp_pool = keys;
  backups = tb_backup_count;
  gp_run(600);
  gp_require_count("flows on the repaired backup", tb_backup_count - backups, 200);
  gp_pool = background;
  gp_set_port(PortShared, 1'b1);

  // The primary's next hop moves to another port and that port falls
  gp_nexthop(1, lk_hop(21, 20'h10001, 1));
  gp_settle(LvlUnderlay, Group, "primary moved", 800, 8);
  gp_set_port(21, 1'b0);
  gp_pool = keys;
  backups = tb_backup_count;
  gp_run(600);
  gp_require_count("flows on the backup after the primary's new port fell",
                   tb_backup_count - backups, 200);
  gp_set_port(21, 1'b1);
  gp_quiet();
  gp_summary("backup port");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// An emptied group refills at once
// ---------------------------------------------------------------------------

task automatic test_group_empty_refill();
  localparam int unsigned Group = 11;
  int unsigned every[$];
  gbl_key_t keys[$];
  gbl_ref_group group;

  gp_setup();
  gp_route(LvlUnderlay, Group);
  lk_load("empty refill");
  gp_create(LvlUnderlay, Group, 200, 30, 8, 5, 1, 1'b1);
  for (int b = 0; b < 32; b++) every.push_back(b);
  gp_keys_for(LvlUnderlay, Group, every, keys);
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  gp_pool = keys;
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficPool);
  gp_run(300);
  foreach (keys[i]) gp_mark_hot(keys[i]);
  lk_reg_write(RegAgingInterval, 32'd1);

  // Every bucket stays busy while the group fills, empties and fills again
  gp_do(GpAdd, LvlUnderlay, Group, 0, 1, 1, "first member");
  gp_check_group(LvlUnderlay, Group, "first member");
  gp_do(GpAdd, LvlUnderlay, Group, 5, 2, 1, "second member");
  gp_settle(LvlUnderlay, Group, "second member", 2000, 4);
  gp_do(GpRemove, LvlUnderlay, Group, 0, 0, 0, "remove first");
  gp_check_group(LvlUnderlay, Group, "remove first");
  gp_do(GpRemove, LvlUnderlay, Group, 5, 0, 0, "remove last");
  gp_check_group(LvlUnderlay, Group, "emptied");
  gp_run(500);
  gp_do(GpAdd, LvlUnderlay, Group, 3, 3, 2, "refill");
  group = gp_groups.get(LvlUnderlay, Group);
  gp_check(group.member[3].count == 32, "model: refill did not take every bucket");
  gp_check_group(LvlUnderlay, Group, "refill at once");
  gp_run(1500);
  gp_quiet();
  gp_summary("empty refill");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// A hit between the scan's read and write cancels the move
// ---------------------------------------------------------------------------

task automatic test_group_hit_cancel();
  localparam int unsigned Group = 13;
  localparam int unsigned IdlePeriod = 1024;
  int unsigned all[$];
  gbl_key_t keys[$];
  gbl_key_t pool_keys[$];
  gbl_key_t target_key;
  tb_lookup items[$];
  tb_lookup item;
  gbl_ref_group group;
  gbl_ref_model moved_model;
  int unsigned target;
  int held;
  int moved;
  int seen_owner;
  int owner;
  int rounds;
  longint pass_clocks;
  logic [31:0] value;

  gp_setup();
  gp_route(LvlUnderlay, Group);
  lk_load("hit cancel");
  gp_create(LvlUnderlay, Group, 300, 60, 4, 6, 0, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Group, 0, 1, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 1);
  for (int b = 0; b < 64; b++) all.push_back(b);
  gp_keys_for(LvlUnderlay, Group, all, keys);

  // Time runs one unit a clock and every bucket is read well within the idle period
  lk_reg_write(RegTimeTick, 32'd1);
  lk_reg_write(RegIdlePeriod, IdlePeriod);
  gp_pool = keys;
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficPool);
  gp_run(IdlePeriod + 200);
  lk_reg_write(RegAgingInterval, 32'd1);
  pass_clocks = gp_pass_clocks(LvlUnderlay);
  held = 0;
  moved = 0;
  rounds = 0;
  if (!$value$plusargs("GP_ROUNDS=%d", rounds)) rounds = 20;

  for (int round = 0; round < rounds; round++) begin
    group  = gp_groups.get(LvlUnderlay, Group);
    // A bucket of the first member, which is 32 over its quota
    target = 64;
    for (int b = 0; b < 64; b++)
    if (group.primary[b] == 0 && target == 64 && $urandom_range(3) == 0) target = b;
    for (int b = 0; b < 64 && target == 64; b++) if (group.primary[b] == 0) target = b;
    if (target == 64) break;
    target_key = keys[0];
    foreach (keys[i]) begin
      int overlay_bucket;
      int underlay_group;
      int underlay_bucket;
      grp_path(lk_model, keys[i], overlay_bucket, underlay_group, underlay_bucket);
      if (underlay_bucket == int'(group.bucket_base + target)) target_key = keys[i];
    end

    // The target goes idle, then a flow starts at it some time into the scan's passes
    pool_keys.delete();
    foreach (keys[i]) if (keys[i] != target_key) pool_keys.push_back(keys[i]);
    gp_pool = pool_keys;
    gp_run(IdlePeriod + 100 + $urandom_range(pass_clocks));

    moved_model = grp_model_copy(lk_model);
    moved_model.und_bucket[group.bucket_base+target] = gp_groups.bucket_of(group, target);
    moved_model.und_bucket[group.bucket_base+target].primary.slot = 1;
    moved_model.und_bucket[group.bucket_base+target].primary.target = 2;
    items.delete();
    for (int k = 0; k < 150; k++) begin
      target_key.key_id = KeyIdWidth'(lk_key_id++);
      item = key_send(target_key);
      item.label = "target";
      item.add_expect(lk_model.predict(target_key, lk_live));
      item.add_expect(moved_model.predict(target_key, lk_live));
      item.mask &= lk_model.last_care & moved_model.last_care;
      items.push_back(item);
      repeat (3) @(posedge clk_i);
    end
    gp_run(100);

    // The owner may change before the first result, never after it
    seen_owner = -1;
    foreach (items[i]) begin
      owner = (items[i].result.nexthop == 2) ? 1 : 0;
      if (seen_owner == 1 && owner == 0)
        gp_fail($sformatf("round %0d: bucket %0d went back to the first member", round, target));
      if (seen_owner == 0 && owner == 1)
        gp_fail($sformatf(
                "round %0d: bucket %0d moved at key %0d of a flow that read it every few clocks",
                round,
                target,
                i
                ));
      seen_owner = owner;
    end
    if (seen_owner == 1) begin
      moved++;
      group.member[0].count--;
      group.member[1].count++;
      group.primary[target] = 1;
      group.backup[target]  = gp_groups.rule_b(LvlUnderlay, group, 1);
      gp_groups.publish(LvlUnderlay, Group);
    end else begin
      held++;
    end
    gp_pool = keys;
    gp_run(200);
  end
  tb_info($sformatf(
          "hit cancel: %0d rounds, %0d targets moved before their flow, %0d held by it",
          moved + held,
          moved,
          held
          ));
  gp_check(moved >= 1 && held >= 1, $sformatf(
           "hit cancel: the rounds need both outcomes, got %0d moved and %0d held", moved, held));

  // Every bucket is busy again, so nothing moves while the scan keeps running.
  // Its passes since the adds have set every backup to its primary's choice.
  gp_run(2 * IdlePeriod);
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_quiet();
  group = gp_groups.get(LvlUnderlay, Group);
  foreach (group.primary[b])
    if (group.primary[b] >= 0)
      group.backup[b] = gp_groups.rule_b(LvlUnderlay, group, group.primary[b]);
  gp_groups.publish(LvlUnderlay, Group);
  gp_before = null;
  gp_check_group(LvlUnderlay, Group, "after the rounds");
  gp_summary("hit cancel");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// A member remove while the scan holds a candidate of the same group
// ---------------------------------------------------------------------------

task automatic test_group_remove_during_scan();
  localparam int unsigned Group = 15;
  int rounds;

  gp_setup();
  gp_route(LvlUnderlay, Group);
  gp_route(LvlUnderlay, GpBackground);
  for (int n = 90; n < 94; n++) lk_model.nexthop[n] = lk_hop(40 + n % 4, 20'h20000 + n, 0);
  lk_load("remove during scan");
  gp_background(2000, 300);
  // No key reads the group, so with the time stopped every bucket is idle
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  gp_pool_background();
  gp_traffic(GpTrafficPool);
  if (!$value$plusargs("GP_ROUNDS=%d", rounds)) rounds = 8;

  for (int round = 0; round < rounds; round++) begin
    // Three members, the first holding every bucket and far over its quota
    lk_reg_write(RegAgingInterval, 32'd0);
    if (gp_groups.is_valid(LvlUnderlay, Group)) gp_do(GpDelete, LvlUnderlay, Group);
    gp_create(LvlUnderlay, Group, 64 * round, 8 * round, 4, 5, round % 4, 1'b1);
    gp_do(GpAdd, LvlUnderlay, Group, 0, 1 + round, 1);
    gp_do(GpAdd, LvlUnderlay, Group, 1, 2 + round, 1);
    gp_do(GpAdd, LvlUnderlay, Group, 2, 3 + round, 2);
    gp_check_group(LvlUnderlay, Group, "before the scan");

    // The scan starts moving idle buckets, and the remove lands while it works
    lk_reg_write(RegAgingInterval, 32'd1 + round % 3);
    gp_run($urandom_range(400));
    gp_do(GpRemove, LvlUnderlay, Group, 1, 0, 0, "remove during the scan");
    gp_settle(LvlUnderlay, Group, $sformatf("round %0d", round), 3000, 8, 1);
  end
  gp_quiet();
  gp_summary("remove during scan");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Raw reads while an unbalanced group is scanned
// ---------------------------------------------------------------------------

// Concurrent access: a raw access with no earlier command pending, under full load
localparam int unsigned GpRawBound = 128;

task automatic test_group_raw_progress();
  localparam int unsigned Group = 17;
  int unsigned all[$];
  gbl_key_t keys[$];
  logic [31:0] value;
  int unsigned tables[4];

  gp_setup();
  gp_route(LvlUnderlay, Group);
  lk_load("raw progress");
  gp_create(LvlUnderlay, Group, 500, 70, 4, 6, 2, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Group, 0, 1, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 1);
  for (int b = 0; b < 64; b++) all.push_back(b);
  gp_keys_for(LvlUnderlay, Group, all, keys);
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  gp_pool = keys;
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficPool);
  gp_run(300);
  foreach (keys[i]) gp_mark_hot(keys[i]);
  // The scrubber takes its share too
  lk_reg_write(RegScrubInterval, 32'd1);
  lk_reg_write(RegAgingInterval, 32'd1);
  gp_run(2 * gp_pass_clocks(LvlUnderlay));
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == 1, $sformatf("raw progress: AGING_UNBALANCED reads %0d, expected 1", value));

  tables = '{TblUndBucket, TblUndActivity, TblUndMember, TblUndGroup};
  for (int i = 0; i < 80; i++) begin
    gp_read_table = tables[i%4];
    gp_read_rows  = '{(gp_read_table == TblUndGroup) ? Group : 500 + $urandom_range(63)};
    gp_serve(GpServeRawTimed);
  end
  $display(
      "LATENCY raw read while an unbalanced group is scanned under full load: worst %0d clocks over %0d reads (bound %0d)",
      gp_raw_worst, gp_raw_count, GpRawBound);
  gp_check(gp_raw_count == 80 && gp_raw_worst <= GpRawBound, $sformatf(
           "raw reads during the scan: %0d done, worst %0d clocks, bound %0d",
           gp_raw_count,
           gp_raw_worst,
           GpRawBound
           ));
  gp_settle(LvlUnderlay, Group, "nothing moved", 10, 2);

  // A deleted group no longer counts as unbalanced
  gp_do(GpDelete, LvlUnderlay, Group, 0, 0, 0, "delete the unbalanced group");
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == 0, $sformatf(
           "raw progress: AGING_UNBALANCED reads %0d after the delete, expected 0", value));
  gp_quiet();
  gp_summary("raw progress");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Remove bound in a 4,096-bucket group
// ---------------------------------------------------------------------------

task automatic test_group_remove_bound();
  localparam int unsigned Group = 19;
  localparam int unsigned Log2 = 12;
  longint bound;
  longint worst;

  gp_setup();
  gp_route(LvlUnderlay, Group);
  lk_load("remove bound");
  gp_create(LvlUnderlay, Group, 0, 0, MemberCount, Log2, 0, 1'b1);
  for (int s = 0; s < 8; s++)
    gp_do(GpAdd, LvlUnderlay, Group, s * (MemberCount / 8), 1 + s, 1 + s % 3);
  gp_traffic(GpTrafficRoutes);
  gp_run(500);

  // The first member owns every bucket, so its remove rewrites all of them
  bound = 96 * (1 << Log2) + 64 * MemberCount + 1024;
  gp_do(GpRemove, LvlUnderlay, Group, 0, 0, 0, "remove the owner of every bucket");
  worst = gp_clocks;
  $display(
      "LATENCY member remove in a %0d-bucket group of %0d member rows under full load: %0d clocks from the last command beat to the completion (bound %0d)",
      1 << Log2, MemberCount, gp_clocks, bound);
  gp_check(gp_clocks >= 0 && gp_clocks <= bound, $sformatf(
           "member remove took %0d clocks, bound %0d", gp_clocks, bound));
  gp_check_group(LvlUnderlay, Group, "after the first remove");

  // A member with a share of the buckets
  gp_do(GpRemove, LvlUnderlay, Group, 3 * (MemberCount / 8), 0, 0, "remove a member with a share");
  $display(
      "LATENCY member remove of a member with a share, %0d buckets, %0d member rows: %0d clocks (bound %0d)",
      1 << Log2, MemberCount, gp_clocks, bound);
  gp_check(gp_clocks >= 0 && gp_clocks <= bound, $sformatf(
           "member remove took %0d clocks, bound %0d", gp_clocks, bound));
  gp_check_group(LvlUnderlay, Group, "after the second remove");
  gp_run(500);
  gp_quiet();
  gp_summary("remove bound");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Commands sent back to back: group down and raw access wait for the engine
// ---------------------------------------------------------------------------

typedef struct {
  logic [7:0]  opcode;
  logic [39:0] arg;
  logic [63:0] beat;
  int unsigned beats;
} gp_burst_t;

gp_burst_t gp_burst_q  [$];
tb_cpl     gp_burst_cpl[$];

// Every command is queued on the stream before the first completion is taken
task automatic gp_burst_body();
  logic  [ 7:0] tag_q  [$];
  logic  [ 7:0] tag;
  logic  [63:0] payload[$];
  tb_cpl        packet;
  gp_burst_cpl.delete();
  foreach (gp_burst_q[i]) begin
    tag = next_tag();
    payload.delete();
    if (gp_burst_q[i].beats != 0) payload.push_back(gp_burst_q[i].beat);
    cmd_push(tb_header(gp_burst_q[i].opcode, tag, 1'b0, gp_burst_q[i].arg), payload);
    tag_q.push_back(tag);
  end
  foreach (gp_burst_q[i]) begin
    cpl_get(packet, GpCommandWait);
    if (tb_util::cpl_mismatch(packet, gp_burst_q[i].opcode, tag_q[i]) != "") begin
      gp_fail({"burst: ", tb_util::cpl_mismatch(packet, gp_burst_q[i].opcode, tag_q[i])});
      cmd_q.delete();
      return;
    end
    gp_burst_cpl.push_back(packet);
  end
endtask

function automatic void gp_burst_member(logic [7:0] opcode, int unsigned index, int unsigned slot,
                                        int unsigned target, int unsigned weight);
  gp_burst_t command;
  command.opcode = opcode;
  command.arg = group_arg(index, 1'b0);
  command.beat = '0;
  command.beat[15:0] = 16'(target);
  command.beat[31:16] = 16'(weight);
  command.beat[40:32] = 9'(slot);
  command.beats = 1;
  gp_burst_q.push_back(command);
endfunction

function automatic void gp_burst_down(int unsigned index, bit down);
  gp_burst_t command;
  command.opcode = OpGroupDown;
  command.arg = 40'(index);
  command.arg[16] = down;
  command.beat = '0;
  command.beats = 0;
  gp_burst_q.push_back(command);
endfunction

function automatic void gp_burst_read(int unsigned table_id, int unsigned row);
  gp_burst_t command;
  command.opcode = OpRawRead;
  command.arg = tb_raw_arg(table_id, row, 2'd0);
  command.beat = '0;
  command.beats = 0;
  gp_burst_q.push_back(command);
endfunction

task automatic gp_burst(input string what);
  gp_serve(GpServeBurst);
  foreach (gp_burst_cpl[i])
    gp_check(gp_burst_cpl[i].hdr.status == StOk, $sformatf(
             "%s: command %0d (opcode %02h) completed with status %02h, expected 00",
             what,
             i,
             gp_burst_cpl[i].hdr.opcode,
             gp_burst_cpl[i].hdr.status
             ));
  gp_burst_q.delete();
endtask

// A raw read of a bucket or member row, taken from the burst, against the model
function automatic void gp_burst_expect(input string what, input int unsigned position,
                                        input int unsigned table_id, input word_t expected,
                                        input word_t mask);
  word_t value;
  int unsigned width;
  if (position >= gp_burst_cpl.size()) return;
  width = tb_table_width(table_id);
  value = gp_burst_cpl[position].word();
  gp_check(((value ^ tb_set_parity(expected, width)) & mask) == 0 && !(^(value & tb_width_mask(width
           ))), $sformatf(
           "%s: raw read of table %0d reads %048h, expected %048h under mask %048h",
           what,
           table_id,
           value,
           tb_set_parity(
               expected, width
           ),
           mask
           ));
endfunction

task automatic test_group_order();
  localparam int unsigned Und1 = 21;
  localparam int unsigned Und2 = 22;
  localparam int unsigned Ovl = 4;
  localparam int unsigned Log2 = GroupLog2Min + 4;
  gbl_ref_group group;
  gbl_member_t  member_mask;
  longint       trapped;
  longint       forwarded;
  int unsigned  last;

  gp_setup();
  lk_model.nexthop[1] = lk_hop(5, 20'h11111, 1);
  lk_model.nexthop[2] = lk_hop(9, 20'h22222, 2);
  lk_model.nexthop[3] = lk_hop(13, 20'h33333, 3);
  gp_route(LvlUnderlay, Und1);
  gp_route(LvlOverlay, Ovl);
  lk_load("order");
  gp_create(LvlUnderlay, Und1, 0, 0, 4, Log2, 0, 1'b0);
  gp_do(GpAdd, LvlUnderlay, Und1, 0, 1, 1);
  gp_create(LvlUnderlay, Und2, 1 << Log2, 4, 4, GroupLog2Min, 1, 1'b0);
  gp_do(GpAdd, LvlUnderlay, Und2, 0, 3, 1);
  gp_create(LvlOverlay, Ovl, 0, 0, 4, GroupLog2Min, 2, 1'b0);
  gp_do(GpAdd, LvlOverlay, Ovl, 1, Und2, 0);
  gp_do(GpAdd, LvlOverlay, Ovl, 0, Und1, 1);
  gp_check_group(LvlUnderlay, Und1, "order set-up");
  gp_check_group(LvlOverlay, Ovl, "order set-up");
  group = gp_groups.get(LvlUnderlay, Und1);
  last = group.bucket_base + group.size() - 1;
  member_mask = '1;
  member_mask.alt_valid = 1'b0;
  member_mask.alt_slot = '0;

  // The last member's remove sets the down bit; a clear sent right after it lands later
  gp_burst_member(OpMemberRemove, Und1, 0, 0, 0);
  gp_burst_down(Und1, 1'b0);
  gp_burst_read(TblUndBucket, last);
  gp_burst("remove, down clear, read");
  void'(gp_groups.remove(LvlUnderlay, Und1, 0));
  gp_groups.publish(LvlUnderlay, Und1);
  lk_model.down[Und1] = 1'b0;
  gp_burst_expect("read after the remove", 2, TblUndBucket, '0, tb_width_mask(
                  tb_table_width(TblUndBucket)));
  gp_check_group(LvlUnderlay, Und1, "emptied");
  // With the down bit clear, overlay flows take the empty primary group and trap
  gp_traffic(GpTrafficRoutes);
  trapped   = tb_reason_count[RsnNoMember];
  forwarded = tb_reason_count[RsnNone];
  gp_run(2000);
  gp_quiet();
  gp_require_count("results trapped with the emptied group's down bit cleared",
                   tb_reason_count[RsnNoMember] - trapped, 400);
  gp_check(tb_reason_count[RsnNone] == forwarded, $sformatf(
           "%0d results forwarded with every flow on the emptied group",
           tb_reason_count[RsnNone] - forwarded
           ));

  // An add to the empty group, raw reads of its last bucket and row, then a
  // remove, an add that clears the down bit, and a set sent right after them
  gp_burst_member(OpMemberAdd, Und1, 1, 1, 1);
  gp_burst_read(TblUndBucket, last);
  gp_burst_read(TblUndMember, group.member_base + 1);
  gp_burst_member(OpMemberRemove, Und1, 1, 0, 0);
  gp_burst_member(OpMemberAdd, Und1, 2, 2, 1);
  gp_burst_down(Und1, 1'b1);
  gp_burst("add, reads, remove, add, down set");
  void'(gp_groups.add(LvlUnderlay, Und1, 1, 1, 1));
  gp_burst_expect("bucket read after the add", 1, TblUndBucket, word_t'(gp_groups.bucket_of(
                  group, group.size() - 1)), tb_width_mask(tb_table_width(TblUndBucket)));
  gp_burst_expect("member read after the add", 2, TblUndMember, word_t'(gp_groups.member_of(group, 1
                  )), word_t'(member_mask));
  void'(gp_groups.remove(LvlUnderlay, Und1, 1));
  void'(gp_groups.add(LvlUnderlay, Und1, 2, 2, 1));
  gp_groups.publish(LvlUnderlay, Und1);
  lk_model.down[Und1] = 1'b1;
  gp_check_group(LvlUnderlay, Und1, "refilled");
  // With the down bit set, overlay flows take the backup group and every flow forwards
  gp_traffic(GpTrafficRoutes);
  trapped   = tb_reason_count[RsnNoMember];
  forwarded = tb_reason_count[RsnNone];
  gp_run(2000);
  gp_quiet();
  gp_require_count("results forwarded after the down bit was set",
                   tb_reason_count[RsnNone] - forwarded, 400);
  gp_check(tb_reason_count[RsnNoMember] == trapped, $sformatf(
           "%0d results trapped with every group holding a member",
           tb_reason_count[RsnNoMember] - trapped
           ));
  gp_summary("order");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// The scan's rate: at most one bucket every AGING_INTERVAL clocks
// ---------------------------------------------------------------------------

task automatic test_group_aging_rate();
  localparam int unsigned Group = 23;
  localparam int unsigned Interval = 400;
  gbl_ref_group group;
  int primary[$];
  int backup[$];
  int moved;
  longint start;
  longint visits;

  gp_setup();
  gp_route(LvlUnderlay, Group);
  lk_load("aging rate");
  gp_create(LvlUnderlay, Group, 600, 80, 4, 6, 1, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Group, 0, 1, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 1);
  gp_check_group(LvlUnderlay, Group, "aging rate set-up");

  // No key reads the group, so every bucket is idle and 32 must move
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  start = cycle;
  lk_reg_write(RegAgingInterval, Interval);
  for (int round = 0; round < 4; round++) begin
    gp_run(3000);
    group = gp_groups.get(LvlUnderlay, Group);
    gp_read_group(LvlUnderlay, Group, group);
    gp_observed(group, primary, backup);
    moved = 0;
    foreach (primary[b]) if (primary[b] == 1) moved++;
    visits = (cycle - start) / Interval + 1;
    tb_info($sformatf("aging rate: %0d buckets moved in %0d clocks", moved, cycle - start));
    gp_check(moved <= visits, $sformatf(
             "aging rate: %0d buckets moved in %0d clocks, at most %0d visits at interval %0d",
             moved,
             cycle - start,
             visits,
             Interval
             ));
  end
  gp_check(moved != 0, "aging rate: the scan moved nothing");
  gp_before = null;
  gp_settle(LvlUnderlay, Group, "aging rate, settled", 64 * Interval + 2000, 4);
  group = gp_groups.get(LvlUnderlay, Group);
  gp_check(group.member[1].count == 32, $sformatf(
           "aging rate: the second member holds %0d buckets, expected 32", group.member[1].count));
  gp_summary("aging rate");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Bucket and member regions are checked each against its own kind
// ---------------------------------------------------------------------------

task automatic test_group_create_regions();
  gp_setup();
  lk_load("create regions");
  // Each member region lies in bucket rows of an earlier group, or in rows an
  // earlier group's bucket count would cover from its member base
  gp_create(LvlUnderlay, 30, 0, 0, 4, 5, 0, 1'b1, "buckets 0-31, members 0-3");
  gp_create(LvlUnderlay, 31, 64, 8, 4, 4, 0, 1'b1, "buckets 64-79, members 8-11");
  gp_create(LvlUnderlay, 32, 100, 40, 4, 4, 0, 1'b1, "buckets 100-115, members 40-43");
  gp_create(LvlUnderlay, 33, 300, 104, 4, 4, 0, 1'b1, "buckets 300-315, members 104-107");
  gp_create(LvlUnderlay, 34, 2, 400, 4, 4, 0, 1'b1, "buckets 2-17 over group 30's buckets");
  gp_create(LvlUnderlay, 35, 400, 2, 4, 4, 0, 1'b1, "members 2-5 over group 30's members");
  gp_create(LvlUnderlay, 36, 40, 500, 4, 4, 0, 1'b1, "buckets 40-55 over group 32's members");
  gp_create(LvlOverlay, 1, 0, 0, 4, 5, 0, 1'b1, "overlay buckets 0-31, members 0-3");
  gp_create(LvlOverlay, 2, 64, 8, 4, 4, 0, 1'b1, "overlay buckets 64-79, members 8-11");
  for (int g = 30; g < 37; g++) gp_check_group(LvlUnderlay, g, "create regions");
  gp_check_group(LvlOverlay, 1, "create regions");
  gp_check_group(LvlOverlay, 2, "create regions");
  gp_summary("create regions");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Bad parity in a bucket that a member command must decode
// ---------------------------------------------------------------------------

localparam int unsigned GpIrqCommand = 1;
localparam int unsigned GpIrqParity = 2;

// Counters, parity log and interrupt status cleared, with the miss action left at its reset value
task automatic gp_clear_log();
  lk_reg_write(RegCtrl, 32'h8000_0000);
  lk_reg_write(RegIntStatus, 32'h7);
endtask

function automatic void gp_mark_bad(int unsigned level, int unsigned row, bit bad);
  if (level == LvlOverlay) begin
    if (bad) lk_model.bad_ovl_bucket[row] = 1'b1;
    else lk_model.bad_ovl_bucket.delete(row);
  end else begin
    if (bad) lk_model.bad_und_bucket[row] = 1'b1;
    else lk_model.bad_und_bucket.delete(row);
  end
endfunction

// The model's word of one bucket, written with inverted or computed parity
task automatic gp_bucket_parity(input int unsigned level, input int unsigned index,
                                input int unsigned bucket, input bit bad);
  gbl_ref_group group;
  group = gp_groups.get(level, index);
  lk_queue_raw(grp_bucket_table(level), group.bucket_base + bucket, word_t'(gp_groups.bucket_of(
               group, bucket)), bad ? RawParityFlip : RawParityCompute);
  lk_run_cmds(bad ? "bad bucket" : "bucket repaired");
  gp_mark_bad(level, group.bucket_base + bucket, bad);
endtask

// Keys through a group's route whose path reads no bad bucket in the model's state
function automatic void gp_clean_keys(input int unsigned level, input int unsigned index,
                                      input int unsigned count, ref gbl_key_t keys[$]);
  gbl_key_t key;
  int       overlay_bucket;
  int       underlay_group;
  int       underlay_bucket;
  int       found;
  found = 0;
  for (int tries = 0; tries < 50 * int'(count) && found < int'(count); tries++) begin
    key = gp_group_key(level, index);
    grp_path(lk_model, key, overlay_bucket, underlay_group, underlay_bucket);
    if (overlay_bucket >= 0 && gp_groups.bad_row(LvlOverlay, overlay_bucket)) continue;
    if (underlay_bucket >= 0 && gp_groups.bad_row(LvlUnderlay, underlay_bucket)) continue;
    keys.push_back(key);
    found++;
  end
  if (found < int'(count))
    gp_fail($sformatf("found %0d of %0d clean keys for group %0d", found, count, index));
endfunction

// Nothing reported yet, so the reports that follow belong to the command
task automatic gp_check_log_clear(input string what);
  logic [31:0] value;
  lk_reg_read(RegPerrCount, value);
  gp_check(value == 0, $sformatf("%s: PERR_COUNT reads %0d before the command", what, value));
  lk_reg_read(RegCmdErrCount, value);
  gp_check(value == 0, $sformatf("%s: CMD_ERR_COUNT reads %0d before the command", what, value));
endtask

// The command's own reports, one for each bad row it read with the first of
// them in the log. A command that read a bad row completed with status
// parity, which counts as a command error, and one that read none with ok.
task automatic gp_check_parity_report(input int unsigned level, input int unsigned index,
                                      input string what);
  int unsigned        rows  [$];
  logic        [31:0] value;
  bit                 read;
  gp_groups.read_rows(level, index, rows);
  read = rows.size() != 0;
  gp_check(gp_status == (read ? StParity : StOk), $sformatf(
           "%s: status %02h, expected %0s", what, gp_status, read ? "parity" : "ok"));
  lk_reg_read(RegPerrCount, value);
  gp_check(value == rows.size(), $sformatf(
           "%s: PERR_COUNT reads %0d, expected %0d for the bad rows the command read",
           what,
           value,
           rows.size()
           ));
  lk_reg_read(RegPerrLog, value);
  if (!read)
    gp_check(!value[31], $sformatf(
             "%s: PERR_LOG %08h is valid, but the command left its bad row unread", what, value));
  else
    gp_check(
        value[31] && value[4:0] == 5'(grp_bucket_table(level)), $sformatf(
        "%s: PERR_LOG %08h, expected valid with table %0d", what, value, grp_bucket_table(level)));
  if (read) begin
    lk_reg_read(RegPerrAddr, value);
    gp_check(value == rows[0], $sformatf("%s: PERR_ADDR %0d, expected row %0d", what, value, rows[0]
             ));
  end
  lk_reg_read(RegCmdErrCount, value);
  gp_check(value == (read ? 1 : 0), $sformatf(
           "%s: CMD_ERR_COUNT reads %0d, expected %0d", what, value, read ? 1 : 0));
  lk_reg_read(RegIntStatus, value);
  gp_check(value[GpIrqParity] == read && value[GpIrqCommand] == read, $sformatf(
           "%s: INT_STATUS %08h, expected the parity and command error bits %0s",
           what,
           value,
           read ? "set" : "clear"
           ));
endtask

// The model's outcomes of the last member command: one where it must read
// the bad row, two where it may leave it, the first reading that row alone
function automatic void gp_check_outcomes(input int count, input int unsigned row,
                                          input string what);
  gp_check(gp_all_outcomes.size() == count, $sformatf(
           "%s: model gives %0d outcomes, expected %0d", what, gp_all_outcomes.size(), count));
  if (gp_all_outcomes.size() != 0)
    gp_check(gp_all_outcomes[0].read_rows.size() == 1 && gp_all_outcomes[0].read_rows[0] == row,
             $sformatf(
             "%s: model reads %0d bad rows, expected row %0d alone",
             what,
             gp_all_outcomes[0].read_rows.size(),
             row
             ));
endfunction

localparam int unsigned GpParityGroup = 25;
localparam int unsigned GpParitySingle = 26;
localparam int unsigned GpParityOverlay = 3;

// Keys that read no bad bucket, then the log cleared under their load
task automatic gp_parity_load(input int unsigned group_keys, input int unsigned overlay_keys,
                              input int unsigned single_keys, input string what);
  gbl_key_t keys[$];
  if (group_keys != 0) gp_clean_keys(LvlUnderlay, GpParityGroup, group_keys, keys);
  if (overlay_keys != 0) gp_clean_keys(LvlOverlay, GpParityOverlay, overlay_keys, keys);
  if (single_keys != 0) gp_clean_keys(LvlUnderlay, GpParitySingle, single_keys, keys);
  gp_pool = keys;
  gp_traffic(GpTrafficFixed);
  gp_run(300);
  gp_clear_log();
  gp_run(100);
  gp_check_log_clear(what);
endtask

function automatic int unsigned gp_pick_bucket(input gbl_ref_group group, input int owner,
                                               input bit same);
  int unsigned picks[$];
  foreach (group.primary[b]) if ((group.primary[b] == owner) == same) picks.push_back(b);
  if (picks.size() == 0) begin
    gp_fail("no bucket to pick for the bad word");
    return 0;
  end
  return picks[$urandom_range(picks.size()-1)];
endfunction

task automatic test_group_remove_parity();
  localparam int unsigned Group = GpParityGroup;
  localparam int unsigned Single = GpParitySingle;
  localparam int unsigned Ovl = GpParityOverlay;
  gbl_ref_group group;
  int unsigned bad;
  int owner;
  int unsigned kept;
  longint forwarded;
  longint trapped;
  logic [31:0] value;
  string what;

  gp_setup();
  lk_model.nexthop[1] = lk_hop(5, 20'h11111, 1);
  lk_model.nexthop[2] = lk_hop(9, 20'h22222, 2);
  lk_model.nexthop[3] = lk_hop(13, 20'h33333, 3);
  lk_model.nexthop[4] = lk_hop(17, 20'h44444, 4);
  gp_route(LvlUnderlay, Group);
  gp_route(LvlUnderlay, Single);
  gp_route(LvlOverlay, Ovl);
  lk_load("remove parity");

  // A swap spreads three members over the buckets: slots 0, 1 and 2 own 8, 8 and 16
  gp_create(LvlUnderlay, Group, 400, 90, 4, 5, 1, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Group, 0, 1, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 2, 3, 2);
  gp_swap(LvlUnderlay, Group, 448, 5);
  gp_check_group(LvlUnderlay, Group, "spread by the swap");
  group = gp_groups.get(LvlUnderlay, Group);
  gp_check(group.member[1].count == 8, $sformatf(
           "model: slot 1 owns %0d buckets after the swap, expected 8", group.member[1].count));

  // One member alone, and an overlay group that falls back to the first group when it is down
  gp_create(LvlUnderlay, Single, 520, 100, 4, 4, 2, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Single, 0, 4, 1);
  gp_create(LvlOverlay, Ovl, 64, 8, 2, 4, 0, 1'b0);
  gp_do(GpAdd, LvlOverlay, Ovl, 1, Group, 0);
  gp_do(GpAdd, LvlOverlay, Ovl, 0, Single, 1);
  gp_check_group(LvlUnderlay, Single, "single member");
  gp_check_group(LvlOverlay, Ovl, "overlay");

  // A bucket of slot 1 goes bad and slot 1 leaves, so that bucket gets a new
  // owner by rule A in bucket order with the other buckets of slot 1
  what = "remove over a bad bucket of the member";
  bad  = gp_pick_bucket(group, 1, 1'b1);
  tb_info(
      $sformatf(
      "remove parity: bucket %0d (row %0d) of slot 1 gets bad parity", bad, group.bucket_base + bad
      ));
  gp_bucket_parity(LvlUnderlay, Group, bad, 1'b1);
  gp_parity_load(200, 100, 50, what);
  forwarded = tb_reason_count[RsnNone];
  gp_do(GpRemove, LvlUnderlay, Group, 1, 0, 0, what);
  gp_check_outcomes(1, group.bucket_base + bad, what);
  gp_run(300);
  gp_check_group(LvlUnderlay, Group, what);
  gp_check_parity_report(LvlUnderlay, Group, what);
  gp_require_count({"results forwarded around the ", what}, tb_reason_count[RsnNone] - forwarded,
                   200);

  // Slot 1 comes back owning nothing, a bucket of slot 0 or 2 goes bad and
  // slot 1 leaves again. No member is below quota, so the bad bucket is left
  // without an owner, and its lost owner keeps it in its count.
  gp_quiet();
  gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 1, "slot 1 back");
  gp_check_group(LvlUnderlay, Group, "slot 1 back");
  what  = "remove over a bad bucket of another member";
  bad   = gp_pick_bucket(group, 1, 1'b0);
  owner = group.primary[bad];
  kept  = (owner >= 0) ? group.member[owner].count : 0;
  tb_info($sformatf(
          "remove parity: bucket %0d (row %0d) of slot %0d gets bad parity",
          bad,
          group.bucket_base + bad,
          owner
          ));
  gp_bucket_parity(LvlUnderlay, Group, bad, 1'b1);
  gp_parity_load(200, 100, 50, what);
  forwarded = tb_reason_count[RsnNone];
  gp_do(GpRemove, LvlUnderlay, Group, 1, 0, 0, what);
  gp_check_outcomes(1, group.bucket_base + bad, what);
  gp_check(owner >= 0 && group.primary[bad] == NoSlot && group.member[owner].count == kept,
           $sformatf(
           "model: bucket %0d owned by slot %0d, count %0d, expected no owner and count %0d kept",
           bad,
           group.primary[bad],
           (owner >= 0) ? group.member[owner].count : 0,
           kept
           ));
  gp_run(300);
  gp_check_group(LvlUnderlay, Group, what);
  gp_check_parity_report(LvlUnderlay, Group, what);
  gp_require_count({"results forwarded around the ", what}, tb_reason_count[RsnNone] - forwarded,
                   200);

  // Slot 1 comes back and takes the bucket without an owner
  gp_quiet();
  gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 1, "slot 1 takes the empty bucket");
  gp_check(group.primary[bad] == 1, "model: slot 1 did not take the empty bucket");
  gp_check_group(LvlUnderlay, Group, "slot 1 takes the empty bucket");

  // Slot 1's weight rises, so slot 1 stays below its quota to the last
  // bucket and the weight change must read every bucket. A bad bucket of slot
  // 0 or 2 is reported and given by rule A to slot 1.
  what = "weight change over a bad owned bucket";
  bad  = gp_pick_bucket(group, 1, 1'b0);
  tb_info($sformatf(
          "remove parity: bucket %0d (row %0d) of slot %0d gets bad parity",
          bad,
          group.bucket_base + bad,
          group.primary[bad]
          ));
  gp_bucket_parity(LvlUnderlay, Group, bad, 1'b1);
  gp_parity_load(200, 100, 50, what);
  forwarded = tb_reason_count[RsnNone];
  gp_do(GpWeight, LvlUnderlay, Group, 1, 0, 2, what);
  gp_check_outcomes(2, group.bucket_base + bad, what);
  gp_check(gp_status == StParity && group.primary[bad] == 1, $sformatf(
           "%s: status %02h and bucket %0d on slot %0d, expected parity and slot 1",
           what,
           gp_status,
           bad,
           group.primary[bad]
           ));
  gp_run(300);
  gp_check_group(LvlUnderlay, Group, what);
  gp_check_parity_report(LvlUnderlay, Group, what);
  gp_require_count({"results forwarded around the ", what}, tb_reason_count[RsnNone] - forwarded,
                   200);
  gp_quiet();

  // A weight change in the single group keeps its one member's quota at 16,
  // which its count already reaches, so no member is below quota and the
  // pass reads no bucket. The bad word stays as it is, unreported, the
  // command completes ok, and lookups of that bucket trap with reason parity
  // until a swap rebuilds the group elsewhere.
  what  = "weight change that reads no bucket";
  group = gp_groups.get(LvlUnderlay, Single);
  bad   = $urandom_range(15);
  tb_info($sformatf(
          "remove parity: bucket %0d (row %0d) of the single group gets bad parity",
          bad,
          group.bucket_base + bad
          ));
  gp_bucket_parity(LvlUnderlay, Single, bad, 1'b1);
  gp_parity_load(200, 100, 50, what);
  gp_do(GpWeight, LvlUnderlay, Single, 0, 0, 3, what);
  gp_check_outcomes(2, group.bucket_base + bad, what);
  gp_check(gp_status == StOk && gp_groups.bad_row(LvlUnderlay, group.bucket_base + bad), $sformatf(
           "%s: status %02h, expected ok with bucket %0d left bad", what, gp_status, bad));
  gp_run(300);
  gp_check_group(LvlUnderlay, Single, what);
  gp_check_parity_report(LvlUnderlay, Single, what);
  gp_quiet();
  trapped = tb_reason_count[RsnParity];
  gp_extra_label = "bad bucket left unread";
  for (int k = 0; k < 8; k++)
    gp_extra.push_back(gp_key_at(LvlUnderlay, Single, group.bucket_base + bad));
  gp_quiet();
  gp_require_count("lookups of the unread bad bucket trapped with reason parity",
                   tb_reason_count[RsnParity] - trapped, 8);
  gp_swap(LvlUnderlay, Single, 544, 4, "swap repairs the single group");
  gp_check(gp_status == StOk, $sformatf("single group swap: status %02h", gp_status));
  gp_check_group(LvlUnderlay, Single, "swap repairs the single group");

  // The single member leaves, so its buckets have no owner and overlay flows take the first group
  gp_do(GpRemove, LvlUnderlay, Single, 0, 0, 0, "empty the single group");
  gp_check(lk_model.down.exists(Single) && lk_model.down[Single], "model: down bit not set");
  gp_check_group(LvlUnderlay, Single, "emptied");
  group = gp_groups.get(LvlUnderlay, Single);

  // An ownerless bucket goes bad, and the add gives it a primary with the others and clears the down bit
  what  = "add over a bad ownerless bucket";
  bad   = $urandom_range(15);
  tb_info($sformatf("remove parity: ownerless bucket %0d of the emptied group gets bad parity", bad
          ));
  gp_bucket_parity(LvlUnderlay, Single, bad, 1'b1);
  gp_parity_load(100, 150, 50, what);
  forwarded = tb_reason_count[RsnNone];
  gp_do(GpAdd, LvlUnderlay, Single, 1, 2, 1, what);
  gp_check_outcomes(1, group.bucket_base + bad, what);
  gp_check(!lk_model.down[Single], "model: down bit still set after the add");
  gp_run(300);
  gp_check_group(LvlUnderlay, Single, what);
  gp_check_parity_report(LvlUnderlay, Single, what);
  gp_require_count({"results forwarded around the ", what}, tb_reason_count[RsnNone] - forwarded,
                   100);

  // The last member leaves over a bad bucket: every bucket is left without an owner and the down bit is set
  gp_quiet();
  what = "last member remove over a bad bucket";
  bad  = $urandom_range(15);
  tb_info($sformatf("remove parity: bucket %0d of the last member gets bad parity", bad));
  gp_bucket_parity(LvlUnderlay, Single, bad, 1'b1);
  gp_parity_load(0, 200, 50, what);
  forwarded = tb_reason_count[RsnNone];
  gp_do(GpRemove, LvlUnderlay, Single, 1, 0, 0, what);
  gp_check_outcomes(1, group.bucket_base + bad, what);
  gp_check(lk_model.down.exists(Single) && lk_model.down[Single], "model: down bit not set");
  gp_run(1000);
  gp_check_group(LvlUnderlay, Single, what);
  gp_check_parity_report(LvlUnderlay, Single, what);
  gp_require_count("overlay results forwarded by the first group after the last member left",
                   tb_reason_count[RsnNone] - forwarded, 300);

  // With every bucket idle the scan balances what the counts allow. The
  // counts kept for lost words hold the first group above quota, and only a
  // swap, which rebuilds the counts, takes it out of AGING_UNBALANCED.
  gp_quiet();
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  lk_reg_write(RegAgingInterval, 32'd1);
  gp_before = null;
  gp_settle(LvlUnderlay, Group, "scan over the kept counts", 3000, 8);
  gp_check(gp_groups.unbalanced() == 1, $sformatf(
           "model: %0d unbalanced groups after the scan, expected the first group alone",
           gp_groups.unbalanced()
           ));
  gp_run(2 * gp_pass_clocks(LvlUnderlay));
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == gp_groups.unbalanced(), $sformatf(
           "scan over the kept counts: AGING_UNBALANCED reads %0d, expected %0d",
           value,
           gp_groups.unbalanced()
           ));
  gp_swap(LvlUnderlay, Group, 400, 5, "swap rebuilds the counts");
  gp_check(gp_status == StOk, $sformatf("swap rebuilds the counts: status %02h", gp_status));
  gp_settle(LvlUnderlay, Group, "swap rebuilds the counts", 3000, 8);
  gp_run(2 * gp_pass_clocks(LvlUnderlay));
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == 0 && gp_groups.unbalanced() == 0, $sformatf(
           "swap rebuilds the counts: AGING_UNBALANCED reads %0d, the model has %0d, expected 0",
           value,
           gp_groups.unbalanced()
           ));
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_summary("remove parity");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// A hit on the scan's candidate while its write waits behind raw reads
// ---------------------------------------------------------------------------

typedef struct {
  int unsigned table_id;
  int unsigned row;
} gp_probe_t;

// Raw reads kept going in the background, with probes of chosen rows slipped in
bit          gp_stream_on;
int unsigned gp_stream_tables [$];
int unsigned gp_stream_first;
int unsigned gp_stream_rows;
int unsigned gp_stream_window;
longint      gp_stream_reads;
gp_probe_t   gp_probe_q       [$];
word_t       gp_probe_words   [$];
longint      gp_probe_cycles  [$];

initial begin
  gp_stream_on = 1'b0;
  gp_stream_window = 4;
  gp_stream_reads = 0;
end

task automatic gp_stream_body();
  logic        [ 7:0] tag_q    [$];
  bit                 is_probe [$];
  logic        [ 7:0] tag;
  logic        [63:0] payload  [$];
  tb_cpl              packet;
  gp_probe_t          probe;
  int unsigned        table_id;
  int unsigned        row;
  int unsigned        turn;
  turn = 0;
  while (gp_stream_on || gp_probe_q.size() != 0 || tag_q.size() != 0) begin
    while (tag_q.size() < int'(gp_stream_window) && (gp_stream_on || gp_probe_q.size() != 0)) begin
      tag = next_tag();
      if (gp_probe_q.size() != 0) begin
        probe = gp_probe_q.pop_front();
        table_id = probe.table_id;
        row = probe.row;
        is_probe.push_back(1'b1);
      end else begin
        table_id = gp_stream_tables[turn%gp_stream_tables.size()];
        row = gp_stream_first + $urandom_range(gp_stream_rows - 1);
        turn++;
        is_probe.push_back(1'b0);
      end
      cmd_push(tb_header(OpRawRead, tag, 1'b0, tb_raw_arg(table_id, row, 2'd0)), payload);
      tag_q.push_back(tag);
    end
    if (tag_q.size() == 0) continue;
    cpl_get(packet);
    tag = tag_q.pop_front();
    if (packet == null) begin
      gp_fail("background raw reads stalled");
      gp_stream_on = 1'b0;
      gp_probe_q.delete();
      cmd_q.delete();
      return;
    end
    if (packet.hdr.opcode != OpRawRead || packet.hdr.tag != tag || packet.hdr.status != StOk)
      gp_fail($sformatf(
              "background raw read: opcode %02h tag %02h status %02h, expected opcode %02h tag %02h status 00",
              packet.hdr.opcode,
              packet.hdr.tag,
              packet.hdr.status,
              OpRawRead,
              tag
              ));
    if (is_probe.pop_front()) begin
      gp_probe_words.push_back(packet.word());
      gp_probe_cycles.push_back(packet.cycle);
    end else begin
      gp_stream_reads++;
    end
  end
endtask

task automatic gp_stream_start(input int unsigned first_table, input int unsigned second_table,
                               input int unsigned first_row, input int unsigned rows);
  gp_stream_tables = '{first_table, second_table};
  gp_stream_first  = first_row;
  gp_stream_rows   = rows;
  gp_stream_reads  = 0;
  gp_probe_q.delete();
  gp_probe_words.delete();
  gp_probe_cycles.delete();
  gp_stream_on = 1'b1;
  gp_serve_op  = GpServeStream;
  gp_serve_requests++;
endtask

task automatic gp_stream_stop();
  gp_stream_on = 1'b0;
  wait (gp_serve_done == gp_serve_requests);
endtask

// Two rows read between the background reads; their words and completion cycles come back
task automatic gp_probe_pair(input gp_probe_t first, input gp_probe_t second, output bit ok);
  longint start;
  gp_probe_words.delete();
  gp_probe_cycles.delete();
  gp_probe_q.push_back(first);
  gp_probe_q.push_back(second);
  start = cycle;
  while (gp_probe_words.size() < 2 && cycle - start < 20000) @(posedge clk_i);
  ok = gp_probe_words.size() == 2;
  if (!ok) gp_fail("probe reads did not complete");
endtask

// Time units from a to b on the 15-bit activity clock
function automatic int unsigned gp_time_span(logic [31:0] from_time, logic [31:0] to_time);
  return int'((to_time - from_time) & ((32'd1 << ActTimeWidth) - 1));
endfunction

task automatic test_group_hit_cancel_held();
  localparam int unsigned Group = 27;
  localparam int unsigned Base = 700;
  localparam int unsigned Size = 16;
  localparam int unsigned IdlePeriod = 2048;
  localparam int unsigned Burst = 4;
  localparam int unsigned RoundsPerGroup = 4;
  int unsigned all[$];
  gbl_key_t keys[$];
  gbl_key_t bucket_key[Size];
  gbl_key_t background[$];
  tb_lookup items[$];
  tb_lookup item;
  gbl_ref_group group;
  gbl_ref_group moved_group;
  gbl_ref_model moved_model;
  gp_probe_t bucket_probe;
  gp_probe_t activity_probe;
  gbl_activity_t activity;
  word_t expected;
  logic [31:0] time_before;
  logic [31:0] time_after;
  longint flow_at[Size];
  int unsigned order[$];
  int unsigned target;
  int unsigned width;
  int unsigned span;
  int rounds;
  int epochs;
  int moved;
  int kept;
  int kept_candidates;
  int checked;
  int first_owner;
  int owner;
  bit candidate;
  bit ok;
  longint idle_at;
  longint last_hit;
  longint burst_start;
  longint reads;
  longint stream_clocks;
  longint stream_start;

  gp_setup();
  lk_model.nexthop[1] = lk_hop(5, 20'h11111, 1);
  lk_model.nexthop[2] = lk_hop(9, 20'h22222, 2);
  gp_route(LvlUnderlay, Group);
  gp_route(LvlUnderlay, GpBackground);
  lk_load("hit cancel held");
  gp_background(1000, 200);
  background = gp_pool;
  if (!$value$plusargs("GP_ROUNDS=%d", rounds)) rounds = 32;
  // Flows start across about one pass of the scan over the level
  if (!$value$plusargs("GP_SPAN=%d", span)) span = 12000;
  for (int b = 0; b < int'(Size); b++) all.push_back(b);
  lk_reg_write(RegTimeTick, 32'd1);
  lk_reg_write(RegIdlePeriod, IdlePeriod);
  epochs = 0;
  moved = 0;
  kept = 0;
  kept_candidates = 0;
  checked = 0;
  reads = 0;
  stream_clocks = 0;

  for (int round = 0; round < rounds; round++) begin
    if (round % RoundsPerGroup == 0) begin
      if (round != 0) begin
        gp_stream_stop();
        reads += gp_stream_reads;
        stream_clocks += cycle - stream_start;
      end

      // A fresh group whose first member holds every bucket, 15 over its
      // quota, with backups on the second member from the start
      lk_reg_write(RegAgingInterval, 32'd0);
      gp_quiet();
      if (gp_groups.is_valid(LvlUnderlay, Group)) gp_do(GpDelete, LvlUnderlay, Group);
      gp_create(LvlUnderlay, Group, Base, 110, 4, 4, 2, 1'b1);
      gp_do(GpAdd, LvlUnderlay, Group, 1, 2, 0);
      gp_do(GpAdd, LvlUnderlay, Group, 0, 1, 1);
      gp_do(GpWeight, LvlUnderlay, Group, 1, 0, 15);
      gp_check_group(LvlUnderlay, Group, "hit cancel held set-up");
      epochs++;
      if (keys.size() == 0) begin
        gp_keys_for(LvlUnderlay, Group, all, keys);
        foreach (keys[i]) begin
          int overlay_bucket;
          int underlay_group;
          int underlay_bucket;
          grp_path(lk_model, keys[i], overlay_bucket, underlay_group, underlay_bucket);
          bucket_key[underlay_bucket-int'(Base)] = keys[i];
        end
      end

      // Every bucket busy under full load, then the scan runs while raw reads
      // keep the bucket and activity memories busy
      gp_pool = background;
      foreach (keys[i]) gp_pool.push_back(keys[i]);
      gp_pool_cyclic = 1'b1;
      gp_traffic(GpTrafficFixed);
      gp_run(IdlePeriod + 200);
      lk_reg_write(RegAgingInterval, 32'd1);
      gp_stream_start(TblUndBucket, TblUndActivity, Base, Size);
      stream_start = cycle;
    end

    // Every bucket of the group goes idle, and each gets a short flow at its own time
    gp_pool = background;
    idle_at = cycle + IdlePeriod + 100;
    order.delete();
    foreach (flow_at[b]) begin
      int at;
      flow_at[b] = idle_at + $urandom_range(span);
      at = order.size();
      foreach (order[i]) begin
        if (at == order.size() && flow_at[b] < flow_at[order[i]]) at = i;
      end
      order.insert(at, b);
    end

    foreach (order[i]) begin
      target = order[i];
      while (cycle < flow_at[target]) @(posedge clk_i);
      group = gp_groups.get(LvlUnderlay, Group);
      candidate = group.primary[target] == 0 && group.any_above();
      lk_reg_read(RegTime, time_before);

      // A move is allowed before the first key only when the first member is above its quota
      moved_group = group.clone();
      moved_group.primary[target] = 1;
      moved_group.backup[target] = gp_groups.rule_b(LvlUnderlay, moved_group, 1);
      moved_model = grp_model_copy(lk_model);
      moved_model.und_bucket[Base+target] = gp_groups.bucket_of(moved_group, target);
      items.delete();
      burst_start = cycle;
      for (int k = 0; k < int'(Burst); k++) begin
        gbl_key_t key;
        key = bucket_key[target];
        key.key_id = KeyIdWidth'(lk_key_id++);
        item = key_send(key);
        item.label = "target";
        item.add_expect(lk_model.predict(key, lk_live));
        item.mask &= lk_model.last_care;
        if (candidate) begin
          item.add_expect(moved_model.predict(key, lk_live));
          item.mask &= moved_model.last_care;
        end
        items.push_back(item);
        repeat (4) @(posedge clk_i);
      end
      while (items[Burst-1].done_cycle < 0 && cycle - burst_start < 5000) @(posedge clk_i);
      if (items[Burst-1].done_cycle < 0) begin
        gp_fail($sformatf("round %0d: the flow's results did not come back", round));
        break;
      end
      lk_reg_read(RegTime, time_after);
      last_hit = items[Burst-1].accept_cycle;

      // The owner may change before the first key, never after it
      first_owner = (items[0].result.nexthop == 2) ? 1 : 0;
      foreach (items[k]) begin
        owner = (items[k].result.nexthop == 2) ? 1 : 0;
        if (owner != first_owner)
          gp_fail($sformatf(
                  "round %0d: bucket %0d read by slot %0d at the first key of its flow and by slot %0d at key %0d",
                  round,
                  target,
                  first_owner,
                  owner,
                  k
                  ));
      end

      if (first_owner == 1 && group.primary[target] == 0) begin
        moved++;
        group.member[0].count--;
        group.member[1].count++;
        group.primary[target] = 1;
        group.backup[target]  = gp_groups.rule_b(LvlUnderlay, group, 1);
        gp_groups.publish(LvlUnderlay, Group);
      end else begin
        // Within the idle period after the flow the bucket keeps its owner and carries no mark
        kept++;
        if (candidate) kept_candidates++;
        bucket_probe   = '{TblUndBucket, Base + target};
        activity_probe = '{TblUndActivity, Base + target};
        gp_probe_pair(bucket_probe, activity_probe, ok);
        if (ok && gp_probe_cycles[1] - last_hit >= longint'(IdlePeriod) - 100) begin
          gp_fail($sformatf(
                  "round %0d: probes of bucket %0d came back %0d clocks after the flow, too late to check within the idle period",
                  round,
                  target,
                  gp_probe_cycles[1] - last_hit
                  ));
        end else if (ok) begin
          checked++;
          width = tb_table_width(TblUndBucket);
          expected = tb_set_parity(word_t'(gp_groups.bucket_of(group, target)), width);
          gp_check(gp_probe_words[0] === expected, $sformatf(
                   "round %0d: bucket %0d reads %s after a flow that read it from slot %0d, expected %s",
                   round,
                   target,
                   gp_bucket_text(
                       gbl_bucket_t'(gp_probe_words[0][$bits(gbl_bucket_t)-1:0])
                   ),
                   first_owner,
                   gp_bucket_text(
                       gp_groups.bucket_of(group, target)
                   )
                   ));
          activity = gbl_activity_t'(gp_probe_words[1][$bits(gbl_activity_t)-1:0]);
          gp_check(!activity.idle_mark && gp_time_span(time_before, 32'(activity.stamp)
                   ) <= gp_time_span(time_before, time_after) && !(^gp_probe_words[1][$bits(
                   gbl_activity_t):0]), $sformatf(
                   "round %0d: activity of bucket %0d reads %05h (mark %0d, stamp %0d) after a flow between times %0d and %0d",
                   round,
                   target,
                   gp_probe_words[1][31:0],
                   activity.idle_mark,
                   activity.stamp,
                   time_before,
                   time_after
                   ));
        end
      end
      // Busy again once checked
      gp_pool.push_back(bucket_key[target]);
    end
    gp_run(200);
  end
  gp_stream_stop();
  reads += gp_stream_reads;
  stream_clocks += cycle - stream_start;

  tb_info($sformatf(
          "hit cancel held: %0d rounds of %0d flows in %0d groups, %0d buckets moved before their flow, %0d kept (%0d of them movable, %0d checked by raw reads), %0d background raw reads in %0d clocks",
          rounds,
          Size,
          epochs,
          moved,
          kept,
          kept_candidates,
          checked,
          reads,
          stream_clocks
          ));
  gp_check(moved >= 1 && kept_candidates >= 1, $sformatf(
           "hit cancel held: the rounds need both outcomes, got %0d moved and %0d movable kept",
           moved,
           kept_candidates
           ));
  // The background reads must have kept coming for the held writes to mean anything
  gp_check(reads * 64 >= stream_clocks, $sformatf(
           "hit cancel held: %0d background raw reads in %0d clocks, fewer than one every 64",
           reads,
           stream_clocks
           ));

  // Every bucket busy again and the scan stopped, so the words are exact
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_run(400);
  gp_quiet();
  gp_before = null;
  gp_check_group(LvlUnderlay, Group, "after the rounds");
  gp_summary("hit cancel held");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// The scan's pace seen from its moves while commands keep the engine busy
// ---------------------------------------------------------------------------

typedef struct {
  logic [7:0] tag;
  int         bucket;
} gp_pace_item_t;

// Paced group, the plain group that takes the commands, and what was seen
int unsigned gp_pace_group;
int unsigned gp_pace_plain;
int unsigned gp_pace_interval;
int unsigned gp_pace_target;
longint      gp_pace_start;
longint      gp_pace_old      [];
longint      gp_pace_new      [];
bit          gp_pace_moved    [];
int          gp_pace_seen     [$ ];
longint      gp_pace_polls;
longint      gp_pace_commands;
longint      gp_pace_busy;
int unsigned gp_pace_turn;

// The two buckets after the last move seen that have not moved yet, which the
// scan reaches next, and now and then any other in case a move was skipped
function automatic int gp_pace_pick(int unsigned size);
  int unsigned from;
  int          found[$];
  gp_pace_turn++;
  if (gp_pace_seen.size() == 0) return int'(gp_pace_turn % size);
  if (gp_pace_turn % 8 == 0) begin
    for (int b = 0; b < int'(size); b++) if (!gp_pace_moved[b]) found.push_back(b);
    return (found.size() == 0) ? 0 : found[$urandom_range(found.size()-1)];
  end
  from = gp_pace_seen[$];
  for (int step = 1; step <= int'(size) && found.size() < 2; step++)
  if (!gp_pace_moved[(from+step)%size]) found.push_back((from + step) % size);
  if (found.size() == 0) return 0;
  return found[gp_pace_turn%found.size()];
endfunction

// A member of the plain group that is missing goes back in, else the next one in turn leaves
int unsigned gp_pace_slot_turn = 0;

function automatic void gp_pace_command(output logic [7:0] opcode, output logic [63:0] beat);
  gbl_ref_group    plain;
  int              missing;
  int unsigned     slot;
  grp_status_set_t allowed;
  plain   = gp_groups.get(LvlUnderlay, gp_pace_plain);
  missing = -1;
  for (int s = 3; s >= 0; s--) if (!plain.member[s].valid) missing = s;
  if (missing >= 0) begin
    slot = missing;
  end else begin
    slot = gp_pace_slot_turn % 4;
    gp_pace_slot_turn++;
  end
  beat = '0;
  beat[40:32] = 9'(slot);
  gp_prev = grp_model_copy(lk_model);
  if (missing < 0) begin
    opcode  = OpMemberRemove;
    allowed = gp_groups.remove(LvlUnderlay, gp_pace_plain, slot);
  end else begin
    opcode = OpMemberAdd;
    beat[15:0] = 16'(3 + slot);
    beat[31:16] = 16'd1;
    allowed = gp_groups.add(LvlUnderlay, gp_pace_plain, slot, 3 + slot, 1);
  end
  if (allowed != grp_only(StOk))
    gp_fail($sformatf(
            "model: plain group command %0d gives statuses %s",
            gp_pace_commands,
            grp_status_text(
                allowed
            )
            ));
  gp_groups.publish(LvlUnderlay, gp_pace_plain);
  gp_make_mixes();
  gp_begin_transition();
endfunction

task automatic gp_pace_body();
  gbl_ref_group         group;
  gbl_bucket_t          bucket;
  gp_pace_item_t        item;
  gp_pace_item_t        open_q        [$];
  logic          [ 7:0] tag;
  logic          [ 7:0] opcode;
  logic          [63:0] beat;
  logic          [63:0] payload       [$];
  tb_cpl                packet;
  longint               accepted;
  longint               next_command;
  longint               command_start;
  longint               deadline;
  bit                   command_open;
  int unsigned          size;
  int unsigned          width;
  int                   bucket_index;

  group = gp_groups.get(LvlUnderlay, gp_pace_group);
  size = group.size();
  width = tb_table_width(TblUndBucket);
  gp_pace_old = new[size];
  gp_pace_new = new[size];
  gp_pace_moved = new[size];
  gp_pace_seen.delete();
  gp_pace_polls = 0;
  gp_pace_commands = 0;
  gp_pace_busy = 0;
  gp_pace_turn = 0;
  command_open = 1'b0;
  cmd_last_cycle_q.delete();

  // Nothing moves before the interval is written
  gp_pace_start = cycle;
  foreach (gp_pace_old[b]) gp_pace_old[b] = gp_pace_start;
  reg_write(RegAgingInterval, gp_pace_interval);
  next_command = cycle + $urandom_range(gp_pace_interval);
  // Four times the visits needed, counted in clocks when no command holds the engine
  deadline = cycle + 4 * longint'(gp_pace_target + 2) * gp_pace_interval + 20000;

  while (gp_pace_seen.size() < int'(gp_pace_target) || open_q.size() != 0) begin
    if (cycle < deadline && gp_pace_seen.size() < int'(gp_pace_target)) begin
      if (!command_open && cycle >= next_command) begin
        gp_pace_command(opcode, beat);
        payload = '{beat};
        tag = next_tag();
        cmd_push(tb_header(opcode, tag, 1'b0, group_arg(gp_pace_plain, 1'b0)), payload);
        open_q.push_back(gp_pace_item_t'{tag: tag, bucket: -1});
        command_open  = 1'b1;
        command_start = cycle;
      end
      while (open_q.size() < 2 + int'(command_open)) begin
        tag = next_tag();
        bucket_index = gp_pace_pick(size);
        payload.delete();
        cmd_push(
            tb_header(
            OpRawRead, tag, 1'b0, tb_raw_arg(TblUndBucket, group.bucket_base + bucket_index, 2'd0)),
            payload);
        open_q.push_back(gp_pace_item_t'{tag: tag, bucket: bucket_index});
      end
    end else if (open_q.size() == 0) begin
      break;
    end

    cpl_get(packet, GpCommandWait);
    item = open_q.pop_front();
    if (packet == null || cmd_last_cycle_q.size() == 0) begin
      gp_fail("pace: the command stream stalled");
      cmd_q.delete();
      gp_end_transition();
      return;
    end
    // The read took place after its packet's last beat was accepted
    accepted = cmd_last_cycle_q.pop_front();
    if (packet.hdr.tag != item.tag)
      gp_fail($sformatf("pace: completion tag %02h, expected %02h", packet.hdr.tag, item.tag));

    if (item.bucket < 0) begin
      gp_check(packet.hdr.status == StOk, $sformatf(
               "pace: plain group command %0d (opcode %02h) completed with status %02h",
               gp_pace_commands,
               packet.hdr.opcode,
               packet.hdr.status
               ));
      gp_end_transition();
      gp_pace_busy += packet.cycle - command_start;
      deadline += packet.cycle - command_start;
      gp_pace_commands++;
      command_open = 1'b0;
      // Room for a visit or a few before the next command
      next_command = cycle + gp_pace_interval + $urandom_range(3 * gp_pace_interval);
      continue;
    end

    gp_pace_polls++;
    bucket = gbl_bucket_t'(packet.word() [$bits(gbl_bucket_t)-1:0]);
    if (packet.hdr.status != StOk || ^(packet.word() & tb_width_mask(
            width
        )) || !bucket.primary.valid || bucket.primary.slot > 1) begin
      gp_fail($sformatf(
              "pace: bucket %0d read with status %02h as %s",
              item.bucket,
              packet.hdr.status,
              gp_bucket_text(
                  bucket
              )
              ));
    end else if (bucket.primary.slot == 1 && !gp_pace_moved[item.bucket]) begin
      gp_pace_moved[item.bucket] = 1'b1;
      gp_pace_new[item.bucket]   = packet.cycle;
      gp_pace_seen.push_back(item.bucket);
    end else if (bucket.primary.slot == 0 && gp_pace_moved[item.bucket]) begin
      gp_fail($sformatf("pace: bucket %0d went back to slot 0", item.bucket));
    end else if (bucket.primary.slot == 0 && accepted > gp_pace_old[item.bucket]) begin
      gp_pace_old[item.bucket] = accepted;
    end
  end
  reg_write(RegAgingInterval, 32'd0);
endtask

// Moves seen in a window, against the visits the interval allows there. A
// visit's write trails its start, by the whole of a command when the engine
// holds the scan for one, so a window may hold one write more than the
// interval gives: at most floor(L / N) + 2 moves in L clocks.
function automatic void gp_pace_check(input string what);
  int     order       [$];
  int     count;
  int     at;
  longint earliest;
  longint span;
  longint allowed;
  longint closest;
  real    density;
  real    densest;
  longint dense_span;
  int     dense_count;
  int     excess;
  longint bad_span;
  int     bad_count;

  // Moves by the completion that first showed them
  foreach (gp_pace_seen[i]) begin
    at = order.size();
    for (int j = 0; j < order.size(); j++) begin
      if (gp_pace_new[gp_pace_seen[i]] < gp_pace_new[order[j]]) begin
        at = j;
        break;
      end
    end
    order.insert(at, gp_pace_seen[i]);
  end

  closest = -1;
  densest = -1.0e9;
  dense_span = 0;
  dense_count = 0;
  excess = 0;
  bad_span = 0;
  bad_count = 0;
  for (int i = 0; i < order.size(); i++) begin
    earliest = gp_pace_old[order[i]];
    for (int j = i; j < order.size(); j++) begin
      if (gp_pace_old[order[j]] < earliest) earliest = gp_pace_old[order[j]];
      span = gp_pace_new[order[j]] - earliest;
      count = j - i + 1;
      allowed = span / gp_pace_interval + 2;
      if (j == i + 1 && (closest < 0 || span < closest)) closest = span;
      density = real'(count) - real'(span) / real'(gp_pace_interval);
      if (density > densest) begin
        densest = density;
        dense_count = count;
        dense_span = span;
      end
      if (count - allowed > excess) begin
        excess = count - int'(allowed);
        bad_count = count;
        bad_span = span;
      end
    end
  end
  $display(
      "PACE %s: interval %0d, %0d moves seen by %0d bucket reads, %0d commands kept the engine busy for %0d of %0d clocks; closest two moves at most %0d clocks apart; densest window %0d moves in %0d clocks",
      what, gp_pace_interval, order.size(), gp_pace_polls, gp_pace_commands, gp_pace_busy,
      cycle - gp_pace_start, closest, dense_count, dense_span);
  gp_check(excess == 0, $sformatf(
           "%s: %0d moves within %0d clocks at interval %0d, at most %0d visits fit there",
           what,
           bad_count,
           bad_span,
           gp_pace_interval,
           bad_span / gp_pace_interval + 2
           ));
  gp_check(order.size() == int'(gp_pace_target), $sformatf(
           "%s: %0d of the %0d moves the quotas need were seen", what, order.size(), gp_pace_target
           ));
  gp_check(gp_pace_commands >= 2, $sformatf(
           "%s: only %0d group commands ran during the scan", what, gp_pace_commands));
endfunction

task automatic test_group_scan_pacing();
  localparam int unsigned Paced = 29;
  localparam int unsigned Plain = 30;
  int unsigned intervals[2];
  bit loaded[2];
  gbl_ref_group group;

  gp_setup();
  lk_model.nexthop[1] = lk_hop(5, 20'h11111, 1);
  lk_model.nexthop[2] = lk_hop(9, 20'h22222, 2);
  gp_route(LvlUnderlay, Plain);
  lk_load("scan pacing");
  gp_create(LvlUnderlay, Plain, 2048, 150, 8, 6, 3, 1'b0);
  for (int s = 0; s < 4; s++) gp_do(GpAdd, LvlUnderlay, Plain, s, 3 + s, 1);
  gp_check_group(LvlUnderlay, Plain, "plain group");
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_pace_group = Paced;
  gp_pace_plain = Plain;
  intervals = '{256, 100};
  loaded = '{1'b1, 1'b0};

  for (int phase = 0; phase < 2; phase++) begin
    // No key reads the paced group and the time stands still, so every bucket
    // is idle. The first member holds all 64 and is 63 over its quota, so every
    // visit until the group is balanced moves a bucket.
    lk_reg_write(RegAgingInterval, 32'd0);
    gp_quiet();
    if (gp_groups.is_valid(LvlUnderlay, Paced)) gp_do(GpDelete, LvlUnderlay, Paced);
    gp_create(LvlUnderlay, Paced, 1200, 140, 2, 6, 0, 1'b1);
    gp_do(GpAdd, LvlUnderlay, Paced, 0, 1, 1);
    gp_do(GpAdd, LvlUnderlay, Paced, 1, 2, 63);
    gp_check_group(LvlUnderlay, Paced, "paced group");
    group = gp_groups.get(LvlUnderlay, Paced);
    gp_pace_target = group.member[0].count - group.member[0].quota;
    gp_freeze_time();
    gp_traffic(loaded[phase] ? GpTrafficRoutes : GpTrafficOff);
    gp_pace_interval = intervals[phase];
    gp_serve(GpServePace);
    gp_pace_check($sformatf("scan pacing, %s", loaded[phase] ? "full lookup load" : "no lookups"));

    // The words the scan settles in, and the plain group after its commands
    lk_reg_write(RegAgingInterval, 32'd1);
    gp_before = null;
    gp_settle(LvlUnderlay, Paced, "paced group settled", 3000, 8);
    gp_check_group(LvlUnderlay, Plain, "plain group after the commands");
  end
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_quiet();
  gp_summary("scan pacing");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Two unbalanced groups, the scan stopped and started again
// ---------------------------------------------------------------------------

task automatic test_group_scan_restart();
  localparam int unsigned First = 33;
  localparam int unsigned Second = 34;
  int unsigned hot_first[$];
  int unsigned hot_second[$];
  gbl_key_t keys_first[$];
  gbl_key_t keys_second[$];
  gbl_key_t keep_keys[$];
  gbl_ref_group group;
  logic [31:0] value;

  gp_setup();
  lk_model.nexthop[1] = lk_hop(5, 20'h11111, 1);
  lk_model.nexthop[2] = lk_hop(9, 20'h22222, 2);
  lk_model.nexthop[3] = lk_hop(13, 20'h33333, 3);
  lk_model.nexthop[4] = lk_hop(17, 20'h44444, 4);
  gp_route(LvlUnderlay, First);
  gp_route(LvlUnderlay, Second);
  lk_load("scan restart");

  // The first members hold every bucket, the second members have weight zero
  gp_create(LvlUnderlay, First, 100, 50, 4, 6, 3, 1'b1);
  gp_do(GpAdd, LvlUnderlay, First, 0, 1, 1);
  gp_do(GpAdd, LvlUnderlay, First, 1, 2, 0);
  gp_create(LvlUnderlay, Second, 300, 60, 4, 5, 1, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Second, 0, 3, 1);
  gp_do(GpAdd, LvlUnderlay, Second, 1, 4, 0);
  gp_check_group(LvlUnderlay, First, "restart set-up");
  gp_check_group(LvlUnderlay, Second, "restart set-up");

  // Flows keep 56 of 64 and 28 of 32 buckets busy
  for (int b = 0; b < 64; b++) hot_first.push_back(b);
  hot_first.shuffle();
  hot_first = hot_first[0:55];
  for (int b = 0; b < 32; b++) hot_second.push_back(b);
  hot_second.shuffle();
  hot_second = hot_second[0:27];
  gp_keys_for(LvlUnderlay, First, hot_first, keys_first);
  gp_keys_for(LvlUnderlay, Second, hot_second, keys_second);
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  gp_pool = keys_first;
  foreach (keys_second[i]) gp_pool.push_back(keys_second[i]);
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficPool);
  gp_run(400);
  foreach (gp_pool[i]) gp_mark_hot(gp_pool[i]);
  lk_reg_write(RegAgingInterval, 32'd1);

  // Quotas 16 and 48 with 8 idle, and 16 and 16 with 4 idle: both stay unbalanced
  gp_do(GpWeight, LvlUnderlay, First, 1, 0, 3, "first group weight 0 to 3");
  gp_do(GpWeight, LvlUnderlay, Second, 1, 0, 1, "second group weight 0 to 1");
  gp_settle(LvlUnderlay, First, "first group, too few idle", 3000, 8);
  gp_settle(LvlUnderlay, Second, "second group, too few idle", 3000, 8);
  group = gp_groups.get(LvlUnderlay, First);
  gp_check(group.member[1].count == 8, $sformatf(
           "first group: %0d buckets moved, 8 were idle", group.member[1].count));
  group = gp_groups.get(LvlUnderlay, Second);
  gp_check(group.member[1].count == 4, $sformatf(
           "second group: %0d buckets moved, 4 were idle", group.member[1].count));
  gp_run(2 * gp_pass_clocks(LvlUnderlay));
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == 2, $sformatf("two unbalanced: AGING_UNBALANCED reads %0d, expected 2", value));

  // The scan stops, keys leave all but 16 and 8 buckets, the time moves on and the rest go idle
  lk_reg_write(RegAgingInterval, 32'd0);
  keep_keys = keys_first[0:15];
  foreach (keys_second[i]) if (i < 8) keep_keys.push_back(keys_second[i]);
  gp_pool = keep_keys;
  gp_run(200);
  lk_reg_write(RegTimeTick, 32'd2);
  gp_run(40);
  lk_reg_write(RegTimeTick, 32'd0);
  gp_run(200);
  gp_hot[LvlUnderlay].delete();
  foreach (keep_keys[i]) gp_mark_hot(keep_keys[i]);

  // Started again, the scan moves every idle bucket that the quotas still need, in both groups
  lk_reg_write(RegAgingInterval, 32'd1);
  gp_before = null;
  gp_settle(LvlUnderlay, First, "first group, more idle", 3000, 8);
  gp_settle(LvlUnderlay, Second, "second group, more idle", 3000, 8);
  group = gp_groups.get(LvlUnderlay, First);
  gp_check(group.member[0].count == 16 && group.member[1].count == 48, $sformatf(
           "first group after the restart: counts %0d and %0d, expected 16 and 48",
           group.member[0].count,
           group.member[1].count
           ));
  group = gp_groups.get(LvlUnderlay, Second);
  gp_check(group.member[0].count == 16 && group.member[1].count == 16, $sformatf(
           "second group after the restart: counts %0d and %0d, expected 16 and 16",
           group.member[0].count,
           group.member[1].count
           ));
  gp_run(2 * gp_pass_clocks(LvlUnderlay));
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == 0, $sformatf("after the restart: AGING_UNBALANCED reads %0d, expected 0", value
           ));
  gp_quiet();
  gp_summary("scan restart");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Remove bound in a 4,096-bucket group while the scan opens a group of full member rows
// ---------------------------------------------------------------------------

task automatic test_group_remove_bound_load();
  localparam int unsigned Removed = 40;
  localparam int unsigned Opened = 41;
  localparam int unsigned Log2 = 12;
  longint bound;

  gp_setup();
  gp_route(LvlUnderlay, Removed);
  lk_load("remove bound under load");

  // The group under test is plain, so the scan spends its time on the other
  // group, which it opens at every pass by reading all of its members' next hops
  gp_create(LvlUnderlay, Removed, 0, 0, MemberCount, Log2, 0, 1'b0);
  for (int s = 0; s < 8; s++)
    gp_do(GpAdd, LvlUnderlay, Removed, s * (MemberCount / 8), 1 + s, 1 + s % 3);
  gp_create(LvlUnderlay, Opened, 1 << Log2, MemberCount, MemberCount, GroupLog2Min, 1, 1'b1);
  for (int s = 0; s < int'(MemberCount); s++)
    gp_do(GpAdd, LvlUnderlay, Opened, s, 1 + s % GpHops, 1, "fill the opened group");
  gp_check_group(LvlUnderlay, Removed, "remove bound set-up");
  gp_check_group(LvlUnderlay, Opened, "remove bound set-up");

  // No key reads the opened group, so its buckets are idle and the first pass moves them
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  gp_traffic(GpTrafficRoutes);
  gp_run(500);
  lk_reg_write(RegAgingInterval, 32'd1);
  gp_run(2000 + $urandom_range(20000));

  bound = 96 * (1 << Log2) + 64 * MemberCount + 1024;
  gp_do(GpRemove, LvlUnderlay, Removed, 0, 0, 0, "remove the owner of every bucket");
  $display(
      "LATENCY member remove in a %0d-bucket group of %0d member rows under full load while the scan opens a %0d-member group: %0d clocks from the last command beat to the completion (bound %0d)",
      1 << Log2, MemberCount, MemberCount, gp_clocks, bound);
  gp_check(
      gp_clocks >= 0 && gp_clocks <= bound, $sformatf(
      "member remove took %0d clocks while the scan opened a group, bound %0d", gp_clocks, bound));
  gp_check_group(LvlUnderlay, Removed, "after the first remove");

  gp_run($urandom_range(20000));
  gp_do(GpRemove, LvlUnderlay, Removed, 3 * (MemberCount / 8), 0, 0,
        "remove a member with a share");
  $display(
      "LATENCY member remove of a member with a share, %0d buckets, %0d member rows, while the scan opens a %0d-member group: %0d clocks (bound %0d)",
      1 << Log2, MemberCount, MemberCount, gp_clocks, bound);
  gp_check(
      gp_clocks >= 0 && gp_clocks <= bound, $sformatf(
      "member remove took %0d clocks while the scan opened a group, bound %0d", gp_clocks, bound));
  gp_check_group(LvlUnderlay, Removed, "after the second remove");

  // The opened group settles as the model's scan does; the keys stop first so the reads go quickly
  gp_quiet();
  gp_before = null;
  gp_settle(LvlUnderlay, Opened, "opened group settled", 5000, 8);
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_summary("remove bound under load");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Pieces shared by the scan tests below
// ---------------------------------------------------------------------------

// The specification paces the scan but gives no time within which a group
// must balance, so these tests allow this many clocks
localparam longint GpScanBound = 200_000;

// Writes AGING_INTERVAL zero at a set clock while the test waits in a command
longint gp_scan_stop_at;
longint gp_scan_stopped;

initial begin : gp_scan_stopper
  gp_scan_stop_at = -1;
  gp_scan_stopped = -1;
  forever begin
    wait (gp_scan_stop_at >= 0);
    while (cycle < gp_scan_stop_at) @(posedge clk_i);
    lk_reg_write(RegAgingInterval, 32'd0);
    gp_scan_stopped = cycle;
    gp_scan_stop_at = -1;
  end
end

// One key for every bucket of a group, by bucket offset
gbl_key_t gp_keys_by_bucket[];

function automatic void gp_bucket_keys(input int unsigned level, input int unsigned index);
  gbl_key_t    keys            [$];
  int unsigned offsets         [$];
  gbl_group_t  entry;
  int          overlay_bucket;
  int          underlay_group;
  int          underlay_bucket;
  int          at;
  entry = lk_model.group_at(level, index);
  gp_keys_by_bucket = new[1 << entry.log2_size];
  foreach (gp_keys_by_bucket[b]) offsets.push_back(b);
  gp_keys_for(level, index, offsets, keys);
  foreach (keys[i]) begin
    grp_path(lk_model, keys[i], overlay_bucket, underlay_group, underlay_bucket);
    at = ((level == LvlOverlay) ? overlay_bucket : underlay_bucket) - int'(entry.bucket_base);
    if (at >= 0 && at < gp_keys_by_bucket.size()) gp_keys_by_bucket[at] = keys[i];
  end
endfunction

// One lookup of each key under the running load. A result must match the
// group model's state or, with models given, any one of them. The next hop
// of each forwarded result comes back, -1 for any other result.
gbl_ref_model gp_sweep_models[ $];
int           gp_sweep_hops  [];

task automatic gp_sweep(input gbl_key_t keys[], input string label);
  tb_lookup    items [$];
  tb_lookup    item;
  gbl_key_t    key;
  gbl_result_t care;
  longint      start;
  foreach (keys[b]) begin
    key = keys[b];
    key.key_id = KeyIdWidth'(lk_key_id++);
    item = key_send(key);
    item.label = label;
    if (gp_sweep_models.size() == 0) begin
      gp_expect(item);
    end else begin
      care = '1;
      foreach (gp_sweep_models[m]) begin
        item.add_expect(gp_sweep_models[m].predict(key, lk_live));
        care &= gp_sweep_models[m].last_care;
      end
      item.mask &= care;
    end
    items.push_back(item);
  end
  start = cycle;
  while (items[$].done_cycle < 0 && cycle - start < 20000) @(posedge clk_i);
  gp_check(items[$].done_cycle >= 0, $sformatf(
           "%s: the results of %0d keys did not come back", label, items.size()));
  gp_sweep_hops = new[items.size()];
  foreach (items[b])
    gp_sweep_hops[b] = (items[b].done_cycle >= 0 && items[b].result.action == ActForward) ?
      int'(items[b].result.nexthop) : -1;
endtask

// The lookup model with every bucket of a group on one member
function automatic gbl_ref_model gp_model_owned(input int unsigned level, input gbl_ref_group group,
                                                input int slot);
  gbl_ref_model copy;
  gbl_bucket_t  bucket;
  copy = grp_model_copy(lk_model);
  bucket.primary = gp_groups.reference(group, slot);
  bucket.backup = gp_groups.reference(group, gp_groups.rule_b(level, group, slot));
  for (int unsigned b = 0; b < group.size(); b++) begin
    if (level == LvlOverlay) copy.ovl_bucket[group.bucket_base+b] = bucket;
    else copy.und_bucket[group.bucket_base+b] = bucket;
  end
  return copy;
endfunction

// Valid member slot whose target is the given next hop or underlay group, or -1
function automatic int gp_slot_of(input gbl_ref_group group, input int target);
  foreach (group.member[s])
  if (group.member[s].valid && int'(group.member[s].target) == target) return s;
  return -1;
endfunction

// Member slot a forwarded result came through. Each underlay group under an
// overlay group in these tests has members of its own next hops.
function automatic int gp_owner_of(input int unsigned level, input gbl_ref_group group,
                                   input int hop);
  gbl_ref_group under;
  if (hop < 0) return -1;
  if (level == LvlUnderlay) return gp_slot_of(group, hop);
  foreach (group.member[s]) begin
    if (!group.member[s].valid) continue;
    under = gp_groups.get(LvlUnderlay, group.member[s].target);
    if (under != null && under.valid && gp_slot_of(under, hop) >= 0) return s;
  end
  return -1;
endfunction

// Each valid member of the model holds its quota of the bucket words
function automatic bit gp_words_balanced(input gbl_ref_group group, input word_t words[$]);
  int          held   [];
  int          slot;
  gbl_bucket_t bucket;
  held = new[group.member_limit];
  foreach (words[b]) begin
    bucket = gbl_bucket_t'(words[b][$bits(gbl_bucket_t)-1:0]);
    if (!bucket.primary.valid) return 1'b0;
    slot = int'(bucket.primary.slot);
    if (slot >= int'(group.member_limit) || !group.member[slot].valid) return 1'b0;
    held[slot]++;
  end
  foreach (group.member[s])
  if (group.member[s].valid && held[s] != int'(group.member[s].quota)) return 1'b0;
  return 1'b1;
endfunction

// Bucket rows read every so often until the group is balanced; the clocks
// that took, or -1 when the bound passed first
longint gp_balanced_after;

task automatic gp_wait_balanced(input int unsigned level, input int unsigned index,
                                input longint bound, input longint every);
  gbl_ref_group group;
  longint       start;
  group = gp_groups.get(level, index);
  start = cycle;
  gp_balanced_after = -1;
  while (gp_balanced_after < 0 && cycle - start <= bound) begin
    gp_read(grp_bucket_table(level), group.bucket_base, group.size());
    if (gp_read_ok && gp_words_balanced(group, gp_read_words)) gp_balanced_after = cycle - start;
    else repeat (every) @(posedge clk_i);
  end
endtask

// The words read of a balanced group whose bucket owners the scan chose in a
// way the test cannot predict: each valid member of the model holds its
// quota, every bucket names a valid member with the backup rule B gives it,
// and each member row holds the model's fields with the count at the quota.
// With old owners given, a bucket holds its old owner or the new slot.
function automatic int gp_check_balanced(input int unsigned level, input int unsigned index,
                                         input gbl_ref_group group, input int old_owner[],
                                         input int new_slot, input string what);
  int           held        [];
  int           errors;
  int           slot;
  int unsigned  width;
  word_t        word;
  gbl_bucket_t  bucket;
  gbl_bucket_t  wanted;
  gbl_ref_group full;
  gbl_member_t  member;
  gbl_member_t  member_mask;
  errors = 0;
  held   = new[group.member_limit];
  if (gp_bucket_words.size() != group.size() || gp_member_words.size() != group.member_limit) begin
    gp_fail($sformatf(
            "%s: read %0d bucket and %0d member words of %s group %0d, expected %0d and %0d",
            what,
            gp_bucket_words.size(),
            gp_member_words.size(),
            grp_level_name(
                level
            ),
            index,
            group.size(),
            group.member_limit
            ));
    return 1;
  end

  // Buckets
  width = tb_table_width(grp_bucket_table(level));
  foreach (gp_bucket_words[b]) begin
    word   = gp_bucket_words[b];
    bucket = gbl_bucket_t'(word[$bits(gbl_bucket_t)-1:0]);
    slot   = bucket.primary.valid ? int'(bucket.primary.slot) : NoSlot;
    wanted = '0;
    if (slot >= 0 && slot < int'(group.member_limit) && group.member[slot].valid &&
        (old_owner.size() == 0 || slot == old_owner[b] || slot == new_slot)) begin
      held[slot]++;
      wanted.primary = gp_groups.reference(group, slot);
      wanted.backup  = gp_groups.reference(group, gp_groups.rule_b(level, group, slot));
    end
    if (!wanted.primary.valid || ((word ^ word_t'(wanted)) & tb_width_mask(
            width - 1
        )) != 0 || ^(word & tb_width_mask(
            width
        )) || (word & ~tb_width_mask(
            width
        )) != 0) begin
      errors++;
      if (errors <= 6)
        gp_fail($sformatf(
                "%s: %s group %0d bucket %0d reads %s, expected %s%s",
                what,
                grp_level_name(
                    level
                ),
                index,
                b,
                gp_bucket_text(
                    bucket
                ),
                wanted.primary.valid ? gp_bucket_text(
                    wanted
                ) : "a valid member",
                (old_owner.size() != 0) ? $sformatf(
                    " from old owner %0d or new slot %0d", old_owner[b], new_slot
                ) : ""
                ));
    end
  end

  // Counts at the quotas
  foreach (group.member[s]) begin
    if (group.member[s].valid && held[s] != int'(group.member[s].quota)) begin
      errors++;
      gp_fail($sformatf(
              "%s: slot %0d of %s group %0d holds %0d buckets, its quota is %0d",
              what,
              s,
              grp_level_name(
                  level
              ),
              index,
              held[s],
              group.member[s].quota
              ));
    end
  end

  // Member rows, without the backup choice
  full = group.clone();
  foreach (full.member[s]) full.member[s].count = full.member[s].quota;
  width = tb_table_width(grp_member_table(level));
  member_mask = '1;
  member_mask.alt_valid = 1'b0;
  member_mask.alt_slot = '0;
  foreach (gp_member_words[s]) begin
    member = gp_groups.member_of(full, s);
    word   = gp_member_words[s];
    if (((word ^ word_t'(member)) & word_t'(member_mask)) != 0 || ^(word & tb_width_mask(
            width
        )) || (word & ~tb_width_mask(
            width
        )) != 0) begin
      errors++;
      if (errors <= 10)
        gp_fail($sformatf(
                "%s: %s group %0d slot %0d reads %s, expected %s",
                what,
                grp_level_name(
                    level
                ),
                index,
                s,
                gp_member_text(
                    gbl_member_t'(word[$bits(gbl_member_t)-1:0])
                ),
                gp_member_text(
                    member
                )
                ));
    end
  end
  return errors;
endfunction

// One member command on a group: an add while a slot is free, a remove while
// three or more members are valid, else a weight change. An add names a
// target from the list, or the next hop target_base + slot when that is set.
int gp_stream_ops[3];

task automatic gp_member_op(input int unsigned level, input int unsigned index,
                            input int unsigned targets[$], input int target_base,
                            input string what);
  gbl_ref_group group;
  int           valid_slots[$];
  int           free_slots [$];
  int           slot;
  int           choice;
  int unsigned  target;
  group = gp_groups.get(level, index);
  foreach (group.member[s]) begin
    if (group.member[s].valid) valid_slots.push_back(s);
    else free_slots.push_back(s);
  end
  choice = $urandom_range(2);
  if (choice == 0 && free_slots.size() == 0) choice = 1;
  if (choice == 2 && valid_slots.size() < 3) choice = (free_slots.size() != 0) ? 0 : 1;
  case (choice)
    0: begin
      slot   = free_slots[$urandom_range(free_slots.size()-1)];
      target = (target_base >= 0) ? target_base + slot : targets[$urandom_range(targets.size()-1)];
      gp_do(GpAdd, level, index, slot, target, 1 + $urandom_range(3), what);
    end
    1: begin
      slot = valid_slots[$urandom_range(valid_slots.size()-1)];
      gp_do(GpWeight, level, index, slot, 0, 1 + $urandom_range(3), what);
    end
    default: begin
      slot = valid_slots[$urandom_range(valid_slots.size()-1)];
      gp_do(GpRemove, level, index, slot, 0, 0, what);
    end
  endcase
  gp_stream_ops[choice]++;
endtask

function automatic string gp_stream_text();
  return $sformatf(
      "%0d adds, %0d weight changes, %0d removes",
      gp_stream_ops[0],
      gp_stream_ops[1],
      gp_stream_ops[2]
  );
endfunction

// Members added at a staging region, then spread over the group's region by a
// swap, which gives every member its quota
task automatic gp_spread(input int unsigned level, input int unsigned index,
                         input int unsigned bucket_base, input int unsigned log2_size,
                         input string what);
  gp_swap(level, index, bucket_base, log2_size, what);
  gp_check_group(level, index, what);
endtask

// A group of 64 buckets at the start of the underlay level, with four
// members of weight one on next hops hop_base + slot. Its member rows, from
// row 1024 on, are the build's most, or +GP_SCANNED_ROWS, and the member
// added later takes slot 40 or the last row.
localparam int unsigned GpScanned = 50;
localparam int unsigned GpScanStaging = 2048;
localparam int unsigned GpScanMembers = 1024;
int unsigned gp_scanned_rows;
int unsigned gp_scanned_new_slot;

task automatic gp_scanned_group(input int unsigned hop_base);
  if (!$value$plusargs("GP_SCANNED_ROWS=%d", gp_scanned_rows)) gp_scanned_rows = MemberCount;
  if (gp_scanned_rows < 5) gp_scanned_rows = 5;
  if (gp_scanned_rows > MemberCount) gp_scanned_rows = MemberCount;
  gp_scanned_new_slot = (gp_scanned_rows > 40) ? 40 : gp_scanned_rows - 1;
  gp_create(LvlUnderlay, GpScanned, GpScanStaging, GpScanMembers, gp_scanned_rows, 6, 1, 1'b1,
            "scanned group");
  gp_check(gp_status == StOk, $sformatf("scanned group create: status %02h", gp_status));
  for (int s = 0; s < 4; s++)
    gp_do(GpAdd, LvlUnderlay, GpScanned, s, hop_base + s, 1, "scanned group");
  gp_spread(LvlUnderlay, GpScanned, 0, 6, "scanned group spread");
endtask

// ---------------------------------------------------------------------------
// Scan progress while a command stream keeps the engine busy with other groups
// ---------------------------------------------------------------------------

task automatic test_group_scan_stream_other();
  localparam int unsigned NewHop = 64;
  int unsigned  und_ids  [ $];
  int unsigned  ovl_ids  [ $];
  int unsigned  hops     [ $];
  gbl_key_t     pool     [ $];
  gbl_key_t     keys     [];
  gbl_ref_group group;
  gbl_bucket_t  bucket;
  longint       bound;
  longint       added;
  int           commands;
  int           held;
  int           quota;

  gp_setup();
  if (!$value$plusargs("GP_SCAN_BOUND=%d", bound)) bound = GpScanBound;
  und_ids = '{51, 52, 53, 54};
  ovl_ids = '{10, 11};
  for (int n = 1; n <= 50; n++) hops.push_back(n);
  gp_route(LvlUnderlay, GpScanned);
  foreach (und_ids[i]) gp_route(LvlUnderlay, und_ids[i]);
  foreach (ovl_ids[i]) gp_route(LvlOverlay, ovl_ids[i]);
  lk_load("scan stream");
  gp_scanned_group(60);

  // Three resilient groups and a plain one beside it, and two overlay groups over those
  gp_create(LvlUnderlay, und_ids[0], 64, 64, 8, 4, 0, 1'b1);
  gp_create(LvlUnderlay, und_ids[1], 128, 72, 8, 5, 2, 1'b1);
  gp_create(LvlUnderlay, und_ids[2], 256, 80, 8, 6, 3, 1'b1);
  gp_create(LvlUnderlay, und_ids[3], 384, 88, 8, 4, 1, 1'b0);
  foreach (und_ids[i]) begin
    for (int s = 0; s < 3; s++)
    gp_do(GpAdd, LvlUnderlay, und_ids[i], s, hops[$urandom_range(hops.size()-1)],
          1 + $urandom_range(2));
  end
  gp_create(LvlOverlay, ovl_ids[0], 0, 0, 8, 4, 2, 1'b1);
  gp_create(LvlOverlay, ovl_ids[1], 32, 8, 8, 5, 0, 1'b1);
  foreach (ovl_ids[i]) begin
    for (int s = 0; s < 2; s++) gp_do(GpAdd, LvlOverlay, ovl_ids[i], s, und_ids[(i+s)%4], 1);
  end
  foreach (und_ids[i]) gp_check_group(LvlUnderlay, und_ids[i], "other group set-up");
  foreach (ovl_ids[i]) gp_check_group(LvlOverlay, ovl_ids[i], "other group set-up");

  // Full load on every bucket of the other groups. No key reads the scanned
  // group, so with the time stopped all of its buckets are idle.
  foreach (und_ids[i]) begin
    gp_bucket_keys(LvlUnderlay, und_ids[i]);
    foreach (gp_keys_by_bucket[b]) pool.push_back(gp_keys_by_bucket[b]);
  end
  foreach (ovl_ids[i]) begin
    gp_bucket_keys(LvlOverlay, ovl_ids[i]);
    foreach (gp_keys_by_bucket[b]) pool.push_back(gp_keys_by_bucket[b]);
  end
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  gp_pool = pool;
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficFixed);
  gp_run(600);
  foreach (pool[i]) gp_mark_hot(pool[i]);
  lk_reg_write(RegAgingInterval, 32'd1);

  // One command in flight at a time, the levels taking turns, with the add among them
  commands = 0;
  for (int n = 0; n < 4; n++) begin
    if (n % 2 == 0)
      gp_member_op(LvlUnderlay, und_ids[$urandom_range(3)], hops, -1, $sformatf(
                   "stream command %0d", commands));
    else
      gp_member_op(LvlOverlay, ovl_ids[$urandom_range(1)], und_ids, -1, $sformatf(
                   "stream command %0d", commands));
    commands++;
  end
  gp_do(GpAdd, LvlUnderlay, GpScanned, gp_scanned_new_slot, NewHop, 1,
        "add that unbalances the scanned group");
  added = cycle;
  group = gp_groups.get(LvlUnderlay, GpScanned);
  quota = group.member[gp_scanned_new_slot].quota;
  gp_scan_stopped = -1;
  gp_scan_stop_at = added + bound;
  while (gp_scan_stopped < 0) begin
    if (commands % 2 == 0)
      gp_member_op(LvlUnderlay, und_ids[$urandom_range(3)], hops, -1, $sformatf(
                   "stream command %0d", commands));
    else
      gp_member_op(LvlOverlay, ovl_ids[$urandom_range(1)], und_ids, -1, $sformatf(
                   "stream command %0d", commands));
    commands++;
  end
  gp_run(200);

  // When the scan stopped, the group must be in a state the scan settles in
  gp_before = null;
  gp_level = LvlUnderlay;
  gp_index = GpScanned;
  gp_what = "scanned group when the scan stopped";
  gp_settle_wait = 0;
  gp_settle_tries = 0;
  gp_settle_remove = -1;
  gp_serve(GpServeSettle);
  held = 0;
  foreach (gp_bucket_words[b]) begin
    bucket = gbl_bucket_t'(gp_bucket_words[b][$bits(gbl_bucket_t)-1:0]);
    if (bucket.primary.valid && bucket.primary.slot == gp_scanned_new_slot) held++;
  end
  $display(
      "SCAN stream on other groups: the added member holds %0d of its quota of %0d buckets when the scan stops %0d clocks after the add (bound %0d, none specified), %0d commands (%s)",
      held, quota, gp_scan_stopped - added, bound, commands, gp_stream_text());

  if (gp_settled) begin
    // The moves as lookups see them
    gp_bucket_keys(LvlUnderlay, GpScanned);
    keys = gp_keys_by_bucket;
    gp_sweep(keys, "scanned group");
    held = 0;
    foreach (gp_sweep_hops[b]) if (gp_sweep_hops[b] == int'(NewHop)) held++;
    gp_check(held == quota, $sformatf(
             "lookups of every bucket reach the added member in %0d buckets, its quota is %0d",
             held,
             quota
             ));
  end else begin
    // How long the scan takes once the stream has stopped
    lk_reg_write(RegAgingInterval, 32'd1);
    gp_wait_balanced(LvlUnderlay, GpScanned, bound, 1000);
    $display(
        "SCAN stream on other groups: with the stream stopped the scanned group is balanced after %0d clocks (-1: not within %0d)",
        gp_balanced_after, bound);
  end

  // The other groups as the scan leaves them: owners from the model, backups by rule B
  lk_reg_write(RegAgingInterval, 32'd1);
  gp_before = null;
  foreach (und_ids[i]) gp_settle(LvlUnderlay, und_ids[i], "other group after the stream", 300, 8);
  foreach (ovl_ids[i]) gp_settle(LvlOverlay, ovl_ids[i], "other group after the stream", 300, 8);
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_quiet();
  gp_summary("scan stream on other groups");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// A command stream on the scanned group itself, then balance once it stops
// ---------------------------------------------------------------------------

// Two resilient overlay groups, each with a member above quota, on the plain
// background group. The underlay level then has no resilient group, so no
// underlay opening holds the overlay scan back.
localparam int unsigned GpSwapped = 20;
localparam int unsigned GpBehind = 21;

// The specification's pass length in steps of the overlay level with the two
// groups at their largest size, 32 buckets of 4 member rows
function automatic longint gp_overlay_pass_steps();
  return longint'(grp_groups(LvlOverlay)) + 2 * (32 + (4 + 3) / 4 + 5);
endfunction

// Swaps of the first group back and forth between two regions, one command
// at a time, until AGING_UNBALANCED reads the target or the limit of
// completions is reached. Returns the completions taken, or -1.
task automatic gp_swap_stream(input int unsigned target, input longint limit, input string what,
                              inout int unsigned swaps, output longint taken);
  logic [31:0] value;
  taken = -1;
  for (longint n = 1; n <= limit && taken < 0; n++) begin
    gp_swap(LvlOverlay, GpSwapped, (swaps % 2 == 0) ? 256 : 0, (swaps % 3 == 0) ? 5 : 4, what);
    swaps++;
    lk_reg_read(RegAgingUnbalanced, value);
    if (value == target) taken = n;
  end
endtask

// A stream of swaps on the group the overlay scan is working on. Each swap
// leaves the group balanced, but only the end of its pass takes it out of
// AGING_UNBALANCED, and the group behind it is balanced only once the scan
// gets there. With AGING_INTERVAL 1 and one command at a time the engine
// runs at most two commands between two overlay steps, so a pass of P steps
// ends within 2P + 2 completions, and two passes within 4P + 2.
task automatic gp_entry_stream();
  gbl_key_t            pool     [ $];
  gbl_ref_group        group;
  int                  no_owners[];
  longint              steps;
  longint              taken;
  int unsigned         swaps;
  logic         [31:0] value;
  longint              waited;

  gp_do(GpDelete, LvlUnderlay, GpScanned, 0, 0, 0, "entry stream: scanned underlay group leaves");
  gp_create(LvlOverlay, GpSwapped, 0, 0, 4, 4, 1, 1'b1, "entry stream: swapped group");
  gp_create(LvlOverlay, GpBehind, 64, 8, 4, 4, 3, 1'b1, "entry stream: group behind");
  for (int s = 0; s < 2; s++) begin
    gp_do(GpAdd, LvlOverlay, GpSwapped, s, GpBackground, 1, "entry stream: swapped group");
    gp_do(GpAdd, LvlOverlay, GpBehind, s, GpBackground, 1, "entry stream: group behind");
  end
  gp_check_group(LvlOverlay, GpSwapped, "entry stream set-up");
  gp_check_group(LvlOverlay, GpBehind, "entry stream set-up");

  // Every bucket of both groups stamped with the time stopped and a long idle
  // period, so the scan cannot move one and both passes end unbalanced
  lk_reg_write(RegIdlePeriod, 32'd1000);
  gp_bucket_keys(LvlOverlay, GpSwapped);
  foreach (gp_keys_by_bucket[b]) pool.push_back(gp_keys_by_bucket[b]);
  gp_bucket_keys(LvlOverlay, GpBehind);
  foreach (gp_keys_by_bucket[b]) pool.push_back(gp_keys_by_bucket[b]);
  gp_pool = pool;
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficFixed);
  gp_run(600);
  gp_quiet();
  lk_reg_write(RegAgingInterval, 32'd1);
  waited = 0;
  value  = 0;
  while (value != 2 && waited < 4 * gp_pass_clocks(
      LvlOverlay
  )) begin
    gp_run(500);
    waited += 500;
    lk_reg_read(RegAgingUnbalanced, value);
  end
  gp_check(
      value == 2, $sformatf(
      "entry stream: AGING_UNBALANCED reads %0d after the scan met both groups, expected 2", value
      ));

  // Swaps until the swapped group's pass ends
  steps = gp_overlay_pass_steps();
  swaps = 0;
  gp_swap_stream(1, 2 * steps + 2, "entry stream: swap", swaps, taken);
  $display(
      "SCAN entry stream: the swapped group left AGING_UNBALANCED after %0d swaps (-1: not within %0d)",
      taken, 2 * steps + 2);
  gp_check(taken >= 0, $sformatf(
           "entry stream: AGING_UNBALANCED does not read 1 within %0d swaps of the group the scan works on",
           2 * steps + 2
           ));

  // The group behind goes idle, and the swaps go on until the scan has balanced it
  lk_reg_write(RegIdlePeriod, 32'd1);
  lk_reg_write(RegTimeTick, 32'd2);
  gp_run(40);
  lk_reg_write(RegTimeTick, 32'd0);
  gp_swap_stream(0, 4 * steps + 2, "entry stream: swap", swaps, taken);
  $display(
      "SCAN entry stream: the group behind left AGING_UNBALANCED after %0d more swaps (-1: not within %0d), pass bound %0d steps",
      taken, 4 * steps + 2, steps);
  gp_check(taken >= 0, $sformatf(
           "entry stream: AGING_UNBALANCED does not read 0 within %0d swaps of the group ahead",
           4 * steps + 2
           ));

  // Both groups as the scan leaves them
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_run(200);
  gp_check_group(LvlOverlay, GpSwapped, "entry stream: swapped group");
  group = gp_groups.get(LvlOverlay, GpBehind);
  gp_read_group(LvlOverlay, GpBehind, group);
  void'(gp_check_balanced(
      LvlOverlay, GpBehind, group, no_owners, NoSlot, "entry stream: group behind"
  ));
endtask

task automatic test_group_scan_stream_own();
  localparam int HopBase = 20;
  int unsigned         no_targets   [ $];
  int                  no_owners    [];
  gbl_key_t            background   [ $];
  gbl_key_t            keys         [];
  gbl_ref_group        group;
  gbl_bucket_t         bucket;
  longint              bound;
  longint              stream_start;
  logic         [31:0] value;
  int                  commands;
  int                  held         [];
  int                  slot;

  gp_setup();
  if (!$value$plusargs("GP_SCAN_BOUND=%d", bound)) bound = GpScanBound;
  if (!$value$plusargs("GP_COMMANDS=%d", commands)) commands = 24;
  gp_route(LvlUnderlay, GpScanned);
  gp_route(LvlUnderlay, GpBackground);
  gp_route(LvlOverlay, GpSwapped);
  gp_route(LvlOverlay, GpBehind);
  lk_load("scan stream own");
  gp_background(1000, 200);
  background = gp_pool;
  gp_scanned_group(HopBase);

  // Full load on another group, so the scanned group's buckets stay idle
  lk_reg_write(RegIdlePeriod, 32'd1);
  gp_freeze_time();
  gp_pool = background;
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficFixed);
  gp_run(400);
  lk_reg_write(RegAgingInterval, 32'd1);

  // An add unbalances the group, then commands on it follow with gaps for the scan
  stream_start = cycle;
  gp_do(GpAdd, LvlUnderlay, GpScanned, gp_scanned_new_slot, HopBase + gp_scanned_new_slot, 1,
        "add that unbalances the scanned group");
  for (int n = 0; n < commands; n++) begin
    gp_run($urandom_range(3000));
    gp_member_op(LvlUnderlay, GpScanned, no_targets, HopBase, $sformatf("own stream command %0d", n
                 ));
  end

  // Balanced within the bound once the stream has stopped
  gp_wait_balanced(LvlUnderlay, GpScanned, bound, 1000);
  $display(
      "SCAN stream on the scanned group: %0d commands (%s) in %0d clocks, then balanced after %0d clocks (-1: not within %0d, none specified)",
      commands + 1, gp_stream_text(), cycle - stream_start, gp_balanced_after, bound);
  gp_check(gp_balanced_after >= 0, $sformatf(
           "the scanned group is not balanced %0d clocks after a stream of %0d commands on it",
           bound,
           commands + 1
           ));
  if (gp_balanced_after >= 0) begin
    gp_run(2 * gp_pass_clocks(LvlUnderlay));
    lk_reg_read(RegAgingUnbalanced, value);
    gp_check(value == 0, $sformatf(
             "own stream: AGING_UNBALANCED reads %0d two passes after the group balanced", value));
  end

  // Words with the scan stopped
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_run(200);
  group = gp_groups.get(LvlUnderlay, GpScanned);
  gp_read_group(LvlUnderlay, GpScanned, group);
  void'(gp_check_balanced(
      LvlUnderlay, GpScanned, group, no_owners, NoSlot, "scanned group after its stream"
  ));

  // Lookups of every bucket each reach a valid member, which holds its quota
  foreach (group.member[s])
    if (group.member[s].valid) gp_sweep_models.push_back(gp_model_owned(LvlUnderlay, group, s));
  gp_bucket_keys(LvlUnderlay, GpScanned);
  keys = gp_keys_by_bucket;
  gp_sweep(keys, "scanned group after its stream");
  gp_sweep_models.delete();
  held = new[group.member_limit];
  foreach (gp_sweep_hops[b]) begin
    slot = gp_slot_of(group, gp_sweep_hops[b]);
    if (slot >= 0) held[slot]++;
    if (b < gp_bucket_words.size()) begin
      bucket = gbl_bucket_t'(gp_bucket_words[b][$bits(gbl_bucket_t)-1:0]);
      gp_check(slot >= 0 && bucket.primary.valid && int'(bucket.primary.slot) == slot, $sformatf(
               "bucket %0d: the lookup reached next hop %0d (slot %0d), the bucket word names %s",
               b,
               gp_sweep_hops[b],
               slot,
               gp_bucket_text(
                   bucket
               )
               ));
    end
  end
  foreach (group.member[s]) begin
    if (group.member[s].valid)
      gp_check(held[s] == int'(group.member[s].quota), $sformatf(
               "lookups reach slot %0d in %0d buckets, its quota is %0d",
               s,
               held[s],
               group.member[s].quota
               ));
  end
  gp_quiet();

  // Swaps on the group the scan works on
  gp_entry_stream();
  gp_summary("scan stream on the scanned group");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// A member add moves idle buckets up to the quota and no bucket that flows read
// ---------------------------------------------------------------------------

task automatic test_group_add_idle_only();
  localparam int unsigned Group = 55;
  localparam int unsigned IdlePeriod = 2048;
  localparam int unsigned NewSlot = 2;
  localparam int unsigned NewHop = 13;
  gbl_key_t            background   [ $];
  gbl_key_t            keys         [];
  gbl_ref_group        spread_state;
  gbl_ref_group        group;
  bit                  active       [];
  int                  owned        [ 2] [$];
  longint              start;
  longint              accepted;
  logic         [31:0] value;
  int                  moved;
  int                  kept;
  int                  idle_left;

  gp_setup();
  gp_route(LvlUnderlay, Group);
  gp_route(LvlUnderlay, GpBackground);
  lk_load("add idle only");
  gp_background(1000, 200);
  background = gp_pool;
  gp_create(LvlUnderlay, Group, GpScanStaging, 0, 8, 6, 3, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Group, 0, 11, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 1, 12, 1);
  gp_spread(LvlUnderlay, Group, 0, 6, "two members spread");
  gp_bucket_keys(LvlUnderlay, Group);
  keys  = gp_keys_by_bucket;

  // Flows on 10 buckets of slot 0 and 24 of slot 1, the other 30 idle
  group = gp_groups.get(LvlUnderlay, Group);
  foreach (group.primary[b]) if (group.primary[b] >= 0) owned[group.primary[b]].push_back(b);
  owned[0].shuffle();
  owned[1].shuffle();
  active = new[group.size()];
  for (int i = 0; i < 10 && i < owned[0].size(); i++) active[owned[0][i]] = 1'b1;
  for (int i = 0; i < 24 && i < owned[1].size(); i++) active[owned[1][i]] = 1'b1;

  // The activity time runs a unit a clock. The flows ride in the cyclic pool
  // with the load, well within the idle period.
  lk_reg_write(RegTimeTick, 32'd1);
  lk_reg_write(RegIdlePeriod, IdlePeriod);
  gp_pool = background;
  foreach (active[b]) if (active[b]) gp_pool.push_back(keys[b]);
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficFixed);
  lk_reg_write(RegAgingInterval, 32'd1);
  start = cycle;
  accepted = keys_accepted;
  gp_run(IdlePeriod + gp_pass_clocks(LvlUnderlay));
  tb_info($sformatf(
          "add idle only: %0d keys in the pool, so each flow's bucket is read about every %0d clocks (idle period %0d)",
          gp_pool.size(),
          longint'(gp_pool.size()) * (cycle - start) / (keys_accepted - accepted + 1),
          IdlePeriod
          ));
  gp_hot[LvlUnderlay].delete();
  foreach (gp_pool[i]) gp_mark_hot(gp_pool[i]);

  // Quotas 16, 16 and 32
  spread_state = gp_groups.get(LvlUnderlay, Group).clone();
  gp_do(GpAdd, LvlUnderlay, Group, NewSlot, NewHop, 2, "add with active flows");
  gp_settle(LvlUnderlay, Group, "add with active flows", 3000, 8);
  group = gp_groups.get(LvlUnderlay, Group);
  gp_run(2 * gp_pass_clocks(LvlUnderlay));
  lk_reg_read(RegAgingUnbalanced, value);
  gp_check(value == gp_groups.unbalanced(), $sformatf(
           "add idle only: AGING_UNBALANCED reads %0d, the model has %0d unbalanced groups",
           value,
           gp_groups.unbalanced()
           ));
  lk_reg_write(RegAgingInterval, 32'd0);

  // Every bucket through lookups: flows keep their owners, idle buckets move as modelled
  gp_sweep(keys, "every bucket after the add");
  moved = 0;
  kept = 0;
  idle_left = 0;
  foreach (gp_sweep_hops[b]) begin
    if (active[b]) begin
      kept++;
      gp_check(gp_sweep_hops[b] == int'(spread_state.member[spread_state.primary[b]].target),
               $sformatf(
               "bucket %0d, read by a flow, moved from slot %0d to next hop %0d",
               b,
               spread_state.primary[b],
               gp_sweep_hops[b]
               ));
    end else if (gp_sweep_hops[b] == int'(NewHop)) begin
      moved++;
    end else if (group.primary[b] == 0) begin
      idle_left++;
    end
  end
  $display(
      "ADD %0d flows kept their owners; %0d of %0d idle buckets moved to the added member (model %0d, quota %0d); slot 0 at %0d of quota %0d with %0d idle buckets left, slot 1 at %0d of quota %0d with only flows left",
      kept, moved, group.size() - kept, group.member[NewSlot].count, group.member[NewSlot].quota,
      group.member[0].count, group.member[0].quota, idle_left, group.member[1].count,
      group.member[1].quota);
  gp_check(moved == int'(group.member[NewSlot].count), $sformatf(
           "lookups reach the added member in %0d buckets, the model moved %0d",
           moved,
           group.member[NewSlot].count
           ));
  // Both limits must have held something back: the quota and the flows
  gp_check(group.member[0].count == group.member[0].quota && idle_left > 0, $sformatf(
           "model: slot 0 at %0d of quota %0d with %0d idle buckets left, the test needs the quota to stop its moves",
           group.member[0].count,
           group.member[0].quota,
           idle_left
           ));
  gp_check(
      group.member[1].count > group.member[1].quota &&
      group.member[NewSlot].count < group.member[NewSlot].quota,
      $sformatf(
      "model: slot 1 at %0d of quota %0d, the added member at %0d of %0d; the test needs flows to hold back moves",
      group.member[1].count,
      group.member[1].quota,
      group.member[NewSlot].count,
      group.member[NewSlot].quota
      ));
  gp_quiet();
  gp_summary("add idle only");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// A member remove changes no surviving member's bucket, seen by lookups
// ---------------------------------------------------------------------------

task automatic test_group_remove_keeps();
  localparam int unsigned Resilient = 56;
  localparam int unsigned Plain = 57;
  localparam int unsigned Overlay = 12;
  localparam int unsigned FirstUnder = 58;
  localparam int unsigned IdlePeriod = 4096;
  gbl_key_t     keys_resilient[];
  gbl_key_t     keys_plain    [];
  gbl_key_t     keys_overlay  [];
  gbl_key_t     keys          [];
  gbl_ref_group group;
  int unsigned  level;
  int unsigned  index;
  int unsigned  target;
  int           weights       [5 ];
  int           owners_before [];
  int           owners_after  [];
  int           valid_slots   [$ ];
  int           slot;
  int           owner;
  int           rounds;
  int           survivors;
  int           moved;
  int           added_checked;
  string        what;

  gp_setup();
  if (!$value$plusargs("GP_ROUNDS=%d", rounds)) rounds = 9;
  gp_route(LvlUnderlay, Resilient);
  gp_route(LvlUnderlay, Plain);
  gp_route(LvlOverlay, Overlay);
  lk_load("remove keeps");

  // A resilient and a plain underlay group, and a resilient overlay group
  // over four underlay groups of one next hop each
  weights = '{1, 1, 2, 1, 3};
  gp_create(LvlUnderlay, Resilient, 2048, 0, 8, 6, 0, 1'b1);
  for (int s = 0; s < 5; s++) gp_do(GpAdd, LvlUnderlay, Resilient, s, 21 + s, weights[s]);
  gp_spread(LvlUnderlay, Resilient, 0, 6, "resilient group spread");
  gp_create(LvlUnderlay, Plain, 2112, 8, 8, 5, 2, 1'b0);
  for (int s = 0; s < 4; s++) gp_do(GpAdd, LvlUnderlay, Plain, s, 31 + s, 1);
  gp_spread(LvlUnderlay, Plain, 64, 5, "plain group spread");
  for (int k = 0; k < 4; k++) begin
    gp_create(LvlUnderlay, FirstUnder + k, 128 + 16 * k, 16 + 2 * k, 2, 4, 1, 1'b0);
    gp_do(GpAdd, LvlUnderlay, FirstUnder + k, 0, 41 + k, 1);
  end
  gp_create(LvlOverlay, Overlay, 64, 0, 8, 5, 3, 1'b1);
  for (int s = 0; s < 4; s++) gp_do(GpAdd, LvlOverlay, Overlay, s, FirstUnder + s, 1 + s % 2);
  gp_spread(LvlOverlay, Overlay, 0, 5, "overlay group spread");

  // Every bucket read about every 140 clocks, so none is idle and the scan moves none
  gp_bucket_keys(LvlUnderlay, Resilient);
  keys_resilient = gp_keys_by_bucket;
  gp_bucket_keys(LvlUnderlay, Plain);
  keys_plain = gp_keys_by_bucket;
  gp_bucket_keys(LvlOverlay, Overlay);
  keys_overlay = gp_keys_by_bucket;
  foreach (keys_resilient[b]) gp_pool.push_back(keys_resilient[b]);
  foreach (keys_plain[b]) gp_pool.push_back(keys_plain[b]);
  foreach (keys_overlay[b]) gp_pool.push_back(keys_overlay[b]);
  lk_reg_write(RegTimeTick, 32'd1);
  lk_reg_write(RegIdlePeriod, IdlePeriod);
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficFixed);
  gp_run(1000);
  foreach (gp_pool[i]) gp_mark_hot(gp_pool[i]);
  lk_reg_write(RegAgingInterval, 32'd1);

  survivors = 0;
  moved = 0;
  added_checked = 0;
  for (int round = 0; round < rounds; round++) begin
    case (round % 3)
      0: begin
        level = LvlUnderlay;
        index = Resilient;
        keys  = keys_resilient;
      end
      1: begin
        level = LvlUnderlay;
        index = Plain;
        keys  = keys_plain;
      end
      default: begin
        level = LvlOverlay;
        index = Overlay;
        keys  = keys_overlay;
      end
    endcase
    group = gp_groups.get(level, index);
    valid_slots.delete();
    foreach (group.member[s]) if (group.member[s].valid) valid_slots.push_back(s);
    slot = valid_slots[$urandom_range(valid_slots.size()-1)];
    target = group.member[slot].target;
    what = $sformatf("round %0d, %s group %0d slot %0d", round, grp_level_name(level), index, slot);

    // Every bucket before and after the remove
    gp_sweep(keys, "before the remove");
    owners_before = new[keys.size()];
    foreach (gp_sweep_hops[b]) owners_before[b] = gp_owner_of(level, group, gp_sweep_hops[b]);
    gp_do(GpRemove, level, index, slot, 0, 0, {what, ", remove"});
    gp_sweep(keys, "after the remove");
    owners_after = new[keys.size()];
    foreach (gp_sweep_hops[b]) owners_after[b] = gp_owner_of(level, group, gp_sweep_hops[b]);
    foreach (owners_before[b]) begin
      if (owners_before[b] < 0) begin
        gp_fail($sformatf("%s: bucket %0d reached next hop of no member before the remove", what, b
                ));
      end else if (owners_before[b] != slot) begin
        survivors++;
        gp_check(owners_after[b] == owners_before[b], $sformatf(
                 "%s: bucket %0d of surviving slot %0d reaches slot %0d after the remove",
                 what,
                 b,
                 owners_before[b],
                 owners_after[b]
                 ));
      end else begin
        moved++;
        gp_check(owners_after[b] >= 0 && owners_after[b] != slot, $sformatf(
                 "%s: bucket %0d of the removed slot reaches slot %0d after the remove",
                 what,
                 b,
                 owners_after[b]
                 ));
      end
    end
    gp_settle(level, index, {what, ", remove"}, 300, 8);

    // Back in with another weight; every bucket has an owner, so none moves
    gp_do(GpAdd, level, index, slot, target, 1 + $urandom_range(2), {what, ", add back"});
    owners_before = owners_after;
    gp_sweep(keys, "after the add");
    foreach (gp_sweep_hops[b]) begin
      owner = gp_owner_of(level, group, gp_sweep_hops[b]);
      added_checked++;
      gp_check(owner == owners_before[b], $sformatf(
               "%s: bucket %0d went from slot %0d to slot %0d on the add",
               what,
               b,
               owners_before[b],
               owner
               ));
    end
    gp_settle(level, index, {what, ", add back"}, 300, 8);
  end
  $display(
      "REMOVE %0d rounds: %0d buckets of surviving members kept their owner through a remove and %0d buckets of removed members moved, as lookups saw them; %0d buckets kept their owner through an add",
      rounds, survivors, moved, added_checked);
  gp_check(survivors > 0 && moved > 0, $sformatf(
           "remove keeps: %0d surviving and %0d moved buckets seen, the test needs both",
           survivors,
           moved
           ));
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_quiet();
  gp_summary("remove keeps");
  gp_flush_errors();
endtask

// ---------------------------------------------------------------------------
// Hits on buckets the scan may hold as candidates see the old or the new owner
// ---------------------------------------------------------------------------

task automatic test_group_candidate_hits();
  localparam int unsigned Group = 62;
  localparam int unsigned IdlePeriod = 128;
  localparam int unsigned NewSlot = 2;
  localparam int unsigned NewHop = 16;
  localparam longint Tail = 5000;
  gbl_key_t     background     [ $];
  gbl_key_t     keys           [];
  gbl_key_t     key;
  gbl_ref_group group;
  gbl_ref_model old_model;
  gbl_ref_model new_model;
  gbl_result_t  care;
  gbl_bucket_t  bucket;
  tb_lookup     hits           [ $];
  tb_lookup     item;
  int           hit_bucket     [ $];
  int           old_owner      [];
  bit           seen_new       [];
  int           old_hits       [];
  int           from_slot      [ 2];
  int           above          [ 2];
  longint       bound;
  longint       added;
  longint       tail_end;
  longint       drain_start;
  bit           sending;
  int           need;
  int           moved_seen;
  int           owner;
  int           sent;
  int           old_total;
  int           new_total;
  int           candidate_hits;
  int           back;
  int           bucket_index;

  gp_setup();
  if (!$value$plusargs("GP_SCAN_BOUND=%d", bound)) bound = GpScanBound;
  gp_route(LvlUnderlay, Group);
  gp_route(LvlUnderlay, GpBackground);
  lk_load("candidate hits");
  gp_background(1000, 200);
  background = gp_pool;
  gp_create(LvlUnderlay, Group, GpScanStaging, 0, 8, 6, 0, 1'b1);
  gp_do(GpAdd, LvlUnderlay, Group, 0, 14, 1);
  gp_do(GpAdd, LvlUnderlay, Group, 1, 15, 1);
  gp_spread(LvlUnderlay, Group, 0, 6, "two members spread");
  gp_bucket_keys(LvlUnderlay, Group);
  keys = gp_keys_by_bucket;

  // The time runs a unit a clock and a hit keeps its bucket busy for 128 clocks
  lk_reg_write(RegTimeTick, 32'd1);
  lk_reg_write(RegIdlePeriod, IdlePeriod);
  gp_pool = background;
  gp_pool_cyclic = 1'b1;
  gp_traffic(GpTrafficFixed);
  lk_reg_write(RegAgingInterval, 32'd1);
  gp_run(1000);

  // Quotas 16, 16 and 32: every move goes from slot 0 or 1 to the added slot
  gp_do(GpAdd, LvlUnderlay, Group, NewSlot, NewHop, 2, "add before the hits");
  added = cycle;
  group = gp_groups.get(LvlUnderlay, Group);
  old_owner = group.primary;
  need = 0;
  for (int s = 0; s < 2; s++) begin
    above[s] = int'(group.member[s].count) - int'(group.member[s].quota);
    need += above[s];
  end
  gp_check(gp_groups.rule_a(group) == int'(NewSlot), $sformatf(
           "model: rule A gives slot %0d, expected the added slot", gp_groups.rule_a(group)));
  old_model = grp_model_copy(lk_model);
  new_model = gp_model_owned(LvlUnderlay, group, NewSlot);
  seen_new = new[group.size()];
  old_hits = new[group.size()];

  // A hit every 4 to 16 clocks on a random bucket, each bucket idle most of
  // the time between its hits, until every move has been seen and a while after
  sending = 1'b1;
  tail_end = -1;
  sent = 0;
  moved_seen = 0;
  old_total = 0;
  new_total = 0;
  candidate_hits = 0;
  back = 0;
  drain_start = -1;
  while (sending || hits.size() != 0) begin
    if (sending) begin
      repeat ($urandom_range(16, 4)) @(posedge clk_i);
      bucket_index = $urandom_range(group.size() - 1);
      key = keys[bucket_index];
      key.key_id = KeyIdWidth'(lk_key_id++);
      item = key_send(key);
      item.label = "hit";
      item.add_expect(old_model.predict(key, lk_live));
      care = old_model.last_care;
      item.add_expect(new_model.predict(key, lk_live));
      care &= new_model.last_care;
      item.mask &= care;
      hits.push_back(item);
      hit_bucket.push_back(bucket_index);
      sent++;
      if (tail_end < 0 && moved_seen == need) tail_end = cycle + Tail;
      if ((tail_end >= 0 && cycle >= tail_end) || cycle - added > bound) begin
        sending = 1'b0;
        drain_start = cycle;
      end
    end else begin
      @(posedge clk_i);
      if (cycle - drain_start > 20000) begin
        gp_fail($sformatf("%0d hits did not come back", hits.size()));
        break;
      end
    end

    while (hits.size() != 0 && hits[0].done_cycle >= 0) begin
      item = hits.pop_front();
      bucket_index = hit_bucket.pop_front();
      owner = (item.result.action == ActForward) ? gp_slot_of(group, int'(item.result.nexthop)) :
          -1;
      if (owner == int'(NewSlot)) begin
        new_total++;
        if (!seen_new[bucket_index]) begin
          seen_new[bucket_index] = 1'b1;
          moved_seen++;
          candidate_hits += old_hits[bucket_index];
        end
      end else if (owner == old_owner[bucket_index]) begin
        old_total++;
        old_hits[bucket_index]++;
        if (seen_new[bucket_index]) begin
          back++;
          if (back <= 4)
            gp_fail($sformatf(
                    "bucket %0d went back from the added slot to slot %0d at the hit accepted in clock %0d",
                    bucket_index,
                    owner,
                    item.accept_cycle
                    ));
        end
      end
    end
  end

  // Moves never took a member below its quota
  from_slot = '{0, 0};
  foreach (seen_new[b])
    if (seen_new[b] && old_owner[b] >= 0 && old_owner[b] < 2) from_slot[old_owner[b]]++;
  $display(
      "HITS %0d hits on the group's buckets over %0d clocks: %0d saw the old owner, %0d the added one; %0d hits saw the old owner of a bucket that moved later; %0d of %0d moves seen (%0d from slot 0, %0d from slot 1), %0d buckets went back",
      sent, cycle - added, old_total, new_total, candidate_hits, moved_seen, need, from_slot[0],
      from_slot[1], back);
  gp_check(moved_seen == need, $sformatf(
           "hits saw %0d of the %0d moves within %0d clocks of the add", moved_seen, need, bound));
  for (int s = 0; s < 2; s++)
    gp_check(from_slot[s] <= above[s], $sformatf(
             "hits saw %0d buckets leave slot %0d, which was %0d above its quota",
             from_slot[s],
             s,
             above[s]
             ));
  gp_check(candidate_hits > 0 && new_total > 0, $sformatf(
           "candidate hits: %0d hits on buckets before they moved and %0d after, the test needs both",
           candidate_hits,
           new_total
           ));

  // Balanced once the hits stop, every backup rewritten by a later pass
  gp_wait_balanced(LvlUnderlay, Group, bound, 1000);
  gp_check(gp_balanced_after >= 0, $sformatf(
           "candidate hits: the group is not balanced %0d clocks after the hits stopped", bound));
  gp_run(gp_pass_clocks(LvlUnderlay));
  lk_reg_write(RegAgingInterval, 32'd0);
  gp_run(200);
  gp_read_group(LvlUnderlay, Group, group);
  void'(gp_check_balanced(LvlUnderlay, Group, group, old_owner, NewSlot, "after the hits"));

  // Lookups of every bucket agree with its word and with the moves the hits saw
  gp_sweep_models.push_back(old_model);
  gp_sweep_models.push_back(new_model);
  gp_sweep(keys, "every bucket after the hits");
  gp_sweep_models.delete();
  foreach (gp_sweep_hops[b]) begin
    owner = gp_slot_of(group, gp_sweep_hops[b]);
    if (b >= gp_bucket_words.size()) break;
    bucket = gbl_bucket_t'(gp_bucket_words[b][$bits(gbl_bucket_t)-1:0]);
    gp_check(owner >= 0 && bucket.primary.valid && int'(bucket.primary.slot) == owner, $sformatf(
             "bucket %0d: the lookup reached next hop %0d (slot %0d), the bucket word names %s",
             b,
             gp_sweep_hops[b],
             owner,
             gp_bucket_text(
                 bucket
             )
             ));
    gp_check(!seen_new[b] || owner == int'(NewSlot), $sformatf(
             "bucket %0d: hits saw it on the added slot, the last lookup on slot %0d", b, owner));
  end
  gp_quiet();
  gp_summary("candidate hits");
  gp_flush_errors();
endtask

`GBL_TB_TEST(group_random)
`GBL_TB_TEST(group_random_aging)
`GBL_TB_TEST(group_last_member)
`GBL_TB_TEST(group_weight_few_idle)
`GBL_TB_TEST(group_backup_port)
`GBL_TB_TEST(group_empty_refill)
`GBL_TB_TEST(group_hit_cancel)
`GBL_TB_TEST(group_remove_during_scan)
`GBL_TB_TEST(group_raw_progress)
`GBL_TB_TEST(group_remove_bound)
`GBL_TB_TEST(group_order)
`GBL_TB_TEST(group_create_regions)
`GBL_TB_TEST(group_aging_rate)
`GBL_TB_TEST(group_remove_parity)
`GBL_TB_TEST(group_hit_cancel_held)
`GBL_TB_TEST(group_scan_pacing)
`GBL_TB_TEST(group_scan_restart)
`GBL_TB_TEST(group_remove_bound_load)
`GBL_TB_TEST(group_scan_stream_other)
`GBL_TB_TEST(group_scan_stream_own)
`GBL_TB_TEST(group_add_idle_only)
`GBL_TB_TEST(group_remove_keeps)
`GBL_TB_TEST(group_candidate_hits)
