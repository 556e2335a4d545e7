// Long-prefix unit tests, included in tb_top

localparam int unsigned LongWays = 4;
localparam int unsigned LongSetBits = $clog2(HostSets);
localparam int unsigned LongHostWidth = $bits(gbl_host_way_t) + 1;
localparam int unsigned LongTernaryWidth = $bits(gbl_ternary_t) + 1;
localparam int unsigned LongInFlight = 16;
localparam int unsigned LongNexthops = 64;
localparam int LongUnknown = -1000000;

// Host-route capacity the requirements state for each build
localparam int unsigned LongHostCapacity = (VrfCount >= 1024) ? 16_384 : 2_048;

typedef struct {
  bit [VrfWidth-1:0] vrf;
  bit                family;
  int unsigned       len;
  bit [127:0]        addr;
  gbl_fwd_t          fwd;
} long_route_t;

function automatic long_route_t long_route(int unsigned vrf, bit family, int unsigned len,
                                           bit [127:0] addr, gbl_fwd_t fwd);
  long_route_t route;
  route.vrf = VrfWidth'(vrf);
  route.family = family;
  route.len = len;
  route.addr = (len <= ref_max_len(family)) ? ref_prefix_mask(family, len, addr) : addr;
  route.fwd = fwd;
  return route;
endfunction

// ---------------------------------------------------------------------------
// Host set index
// ---------------------------------------------------------------------------

class long_hash;
  static bit [31:0] crc_table[256];

  static function string name_of(long_route_t route);
    return gbl_ref_model::route_name(route.vrf, route.family, route.len, route.addr);
  endfunction

  static bit table_ready = 1'b0;

  // Low address bits that give each CRC bit alone
  static bit [31:0] inverse[32];
  static bit inverse_ready = 1'b0;

  static function void build_table();
    bit [31:0] value;
    for (int n = 0; n < 256; n++) begin
      value = 32'(n);
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
      crc_table[n] = value;
    end
    table_ready = 1'b1;
  endfunction

  // zlib.crc32 over the VRF as two bytes and the 16 address bytes
  static function bit [31:0] crc(bit [VrfWidth-1:0] vrf, bit [127:0] addr);
    bit [143:0] text;
    bit [ 31:0] value;
    if (!table_ready) build_table();
    text  = {16'(vrf), addr};
    value = '1;
    for (int i = 0; i < 18; i++) value = (value >> 8) ^ crc_table[value[7:0]^text[143-8*i-:8]];
    return ~value;
  endfunction

  static function int unsigned set_of(bit [VrfWidth-1:0] vrf, bit [127:0] addr, int unsigned bank);
    bit [31:0] value;
    value = crc(vrf, addr);
    return (bank == 0) ? value % HostSets : (value >> 16) % HostSets;
  endfunction

  // The CRC is affine in the message, and any 32 consecutive message bits reach every CRC value
  static function void build_inverse();
    bit [31:0] column[32];
    bit [31:0] combo [32];
    bit [31:0] swap;
    bit [31:0] zero;
    int        pivot;
    zero = crc('0, '0);
    for (int i = 0; i < 32; i++) begin
      column[i] = crc('0, 128'(1) << i) ^ zero;
      combo[i]  = 32'(1) << i;
    end
    for (int b = 0; b < 32; b++) begin
      pivot = -1;
      for (int r = b; r < 32; r++) if (pivot < 0 && column[r][b]) pivot = r;
      if (pivot < 0) begin
        $error("long_hash: CRC columns are singular at bit %0d", b);
        return;
      end
      swap = column[b];
      column[b] = column[pivot];
      column[pivot] = swap;
      swap = combo[b];
      combo[b] = combo[pivot];
      combo[pivot] = swap;
      for (int r = 0; r < 32; r++) begin
        if (r != b && column[r][b]) begin
          column[r] ^= column[b];
          combo[r] ^= combo[b];
        end
      end
    end
    foreach (inverse[b]) inverse[b] = combo[b];
    inverse_ready = 1'b1;
  endfunction

  // Address bits 127:32 from high, bits 31:0 chosen so that the CRC equals target
  static function bit [127:0] address_with_crc(bit [VrfWidth-1:0] vrf, bit [95:0] high,
                                               bit [31:0] target);
    bit [31:0] delta;
    bit [31:0] low;
    if (!inverse_ready) build_inverse();
    delta = target ^ crc(vrf, {high, 32'b0});
    low   = '0;
    for (int b = 0; b < 32; b++) if (delta[b]) low ^= inverse[b];
    return {high, low};
  endfunction

  // A random address under high whose sets are set0 in bank 0 and set1 in bank 1
  static function bit [127:0] addr_for_sets(bit [VrfWidth-1:0] vrf, bit [95:0] high,
                                            int unsigned set0, int unsigned set1);
    bit [31:0] target;
    target = $urandom;
    target[LongSetBits-1:0] = LongSetBits'(set0);
    target[16+:LongSetBits] = LongSetBits'(set1);
    return address_with_crc(vrf, high, target);
  endfunction
endclass

function automatic string long_name(long_route_t route);
  return long_hash::name_of(route);
endfunction

// ---------------------------------------------------------------------------
// Placement by the specification's rule
// ---------------------------------------------------------------------------

class long_place;
  // Way slot (bank * HostSets + set) * LongWays + way, or ternary entry, to route name
  string       way_owner[int];
  string       entry_owner[int];
  // Route name to its way slot, -1 - entry for the ternary table, or LongUnknown
  int          where[string];
  long_route_t route[string];
  bit          exact;
  int unsigned both_full;

  function new();
    exact = 1'b1;
    both_full = 0;
  endfunction

  static function int slot(int unsigned bank, int unsigned set, int unsigned way);
    return (int'(bank) * int'(HostSets) + int'(set)) * LongWays + int'(way);
  endfunction

  function int unsigned used(int unsigned bank, int unsigned set);
    int unsigned count;
    count = 0;
    for (int w = 0; w < LongWays; w++) if (way_owner.exists(slot(bank, set, w))) count++;
    return count;
  endfunction

  function int free_way(int unsigned bank, int unsigned set);
    for (int w = 0; w < LongWays; w++) if (!way_owner.exists(slot(bank, set, w))) return w;
    return -1;
  endfunction

  function int free_entry();
    for (int e = 0; e < TernaryEntries; e++) if (!entry_owner.exists(e)) return e;
    return -1;
  endfunction

  // A new route where the rule puts it; 0 when the rule leaves its place open
  function bit place(long_route_t value);
    string       name;
    int unsigned set0;
    int unsigned set1;
    int unsigned used0;
    int unsigned used1;
    int unsigned bank;
    int unsigned set;
    int          entry;
    name = long_hash::name_of(value);
    route[name] = value;
    if (value.len == 128) begin
      set0  = long_hash::set_of(value.vrf, value.addr, 0);
      set1  = long_hash::set_of(value.vrf, value.addr, 1);
      used0 = used(0, set0);
      used1 = used(1, set1);
      if (used0 < LongWays || used1 < LongWays) begin
        bank = (used0 <= used1) ? 0 : 1;
        set = (bank == 0) ? set0 : set1;
        where[name] = slot(bank, set, free_way(bank, set));
        way_owner[where[name]] = name;
        return 1'b1;
      end
      both_full++;
      exact = 1'b0;
      where[name] = LongUnknown;
      return 1'b0;
    end
    entry = free_entry();
    if (entry < 0) begin
      exact = 1'b0;
      where[name] = LongUnknown;
      return 1'b0;
    end
    entry_owner[entry] = name;
    where[name] = -1 - entry;
    return 1'b1;
  endfunction

  function void remove(string name);
    if (!where.exists(name)) return;
    if (where[name] >= 0) way_owner.delete(where[name]);
    else if (where[name] != LongUnknown) entry_owner.delete(-1 - where[name]);
    where.delete(name);
    route.delete(name);
  endfunction

  function void set_fwd(string name, gbl_fwd_t fwd);
    if (route.exists(name)) route[name].fwd = fwd;
  endfunction

  static function word_t way_word(long_route_t value);
    gbl_host_way_t way;
    way.valid = 1'b1;
    way.vrf   = value.vrf;
    way.addr  = value.addr;
    way.fwd   = value.fwd;
    return tb_set_parity(word_t'(way), LongHostWidth);
  endfunction

  static function word_t entry_word(long_route_t value);
    gbl_ternary_t entry;
    entry.valid = 1'b1;
    entry.vrf   = value.vrf;
    entry.len   = LenWidth'(value.len);
    entry.addr  = value.addr;
    entry.fwd   = value.fwd;
    return tb_set_parity(word_t'(entry), LongTernaryWidth);
  endfunction

  // Place of a route as the last scan read it
  function string where_text(string name);
    int place;
    if (!where.exists(name)) return "absent";
    place = where[name];
    if (place == LongUnknown) return "unknown";
    if (place < 0) return $sformatf("ternary entry %0d", -1 - place);
    return $sformatf(
        "bank %0d set %0d way %0d",
        place / LongWays / int'(HostSets),
        (place / LongWays) % int'(HostSets),
        place % LongWays
    );
  endfunction

  function int unsigned unknown_count();
    int unsigned count;
    count = 0;
    foreach (where[name]) if (where[name] == LongUnknown) count++;
    return count;
  endfunction
endclass

// ---------------------------------------------------------------------------
// State shared by the tests
// ---------------------------------------------------------------------------

// A route command with its model effect, issued at most once per route at a time
class long_log_entry;
  string       name;
  long_route_t route;
  bit          old_present;
  gbl_fwd_t    old_fwd;
  bit          new_present;
  gbl_fwd_t    new_fwd;
  longint      issue_cycle;
  longint      done_cycle;
endclass

typedef struct {
  logic [7:0]         opcode;
  long_route_t        route;
  logic [63:FwdWidth] fwd_high;  // forwarding beat bits above the index, zero but in range cases
  int unsigned        accept;    // one bit per acceptable status code
  string              label;
} long_cmd_t;

long_place     long_places;
long_cmd_t     long_cmd_q         [$];
long_log_entry long_log           [$];
gbl_status_e   long_last_status;
long_route_t   long_intent        [string];
string         long_intent_names  [$];
long_route_t   long_pool          [$];
long_route_t   long_trie_pool     [$];
int unsigned   long_vrfs          [$];
bit            long_engine;
int unsigned   long_cmd_errors;

// Lookups checked against every state their flight could have seen
tb_lookup      long_watch_q       [$];
bit            long_feed_on;
int unsigned   long_feed_depth;
int unsigned   long_feed_pool_pct;
longint        long_checked;
longint        long_by_source     [4];
longint        long_parity_traps;
longint        long_loose_traps;
longint        long_residents_hit;

// Words injected with bad parity: host sets as bank * HostSets + set, ternary routes by entry
bit            long_bad_set       [int];
long_route_t   long_bad_entry     [int];

// Raw reads in bulk
int unsigned   long_raw_tables    [$];
int unsigned   long_raw_rows      [$];
word_t         long_raw_words     [$];
gbl_status_e   long_raw_status    [$];
int            long_scan_q        [$];

initial begin
  long_feed_on = 1'b0;
  long_feed_depth = 6;
  long_feed_pool_pct = 50;
  long_checked = 0;
  long_parity_traps = 0;
  long_loose_traps = 0;
  long_residents_hit = 0;
  foreach (long_by_source[s]) long_by_source[s] = 0;
  long_cmd_errors = 0;
end

function automatic int unsigned long_bit(gbl_status_e status);
  return 32'(1) << int'(status);
endfunction

function automatic gbl_fwd_t long_random_fwd();
  case ($urandom_range(
      7
  ))
    0: return tb_fwd_special($urandom_range(1), 8'($urandom));
    default: return tb_fwd(FwdNexthop, 1 + $urandom_range(LongNexthops - 1));
  endcase
endfunction

// ---------------------------------------------------------------------------
// Route commands, pipelined, with the model updated on each completion
// ---------------------------------------------------------------------------

function automatic bit long_tracked(long_route_t route);
  return int'(route.vrf) < VrfCount && route.len <= ref_max_len(route.family);
endfunction

function automatic bit long_route_present(long_route_t route, output gbl_fwd_t fwd);
  int slot;
  fwd  = '0;
  slot = gbl_ref_model::route_slot(route.vrf, route.family, route.len);
  if (!lk_model.route_fwd.exists(slot)) return 1'b0;
  if (!lk_model.route_fwd[slot].exists(route.addr)) return 1'b0;
  fwd = lk_model.route_fwd[slot][route.addr];
  return 1'b1;
endfunction

function automatic void long_route_set(long_route_t route, bit present, gbl_fwd_t fwd);
  if (present) lk_model.add_route(route.vrf, route.family, route.len, route.addr, fwd);
  else lk_model.delete_route(route.vrf, route.family, route.len, route.addr);
endfunction

function automatic bit long_is_long(long_route_t route);
  return route.family == FamilyV6 && route.len > V6AddrWidth && route.len <= 128;
endfunction

function automatic long_log_entry long_issue(long_cmd_t command, logic [7:0] tag);
  logic          [63:0] payload[$];
  long_log_entry        entry;
  payload.push_back(command.route.addr[127:64]);
  payload.push_back(command.route.addr[63:0]);
  if (command.opcode == OpRouteAdd || command.opcode == OpRouteModify)
    payload.push_back({command.fwd_high, command.route.fwd});
  cmd_push(tb_header(
           command.opcode,
           tag,
           1'b0,
           route_arg(
               command.route.vrf, command.route.family, command.route.len)
           ), payload);
  if (!long_tracked(command.route)) return null;
  entry = new();
  entry.name = long_name(command.route);
  entry.route = command.route;
  entry.route.addr = ref_prefix_mask(command.route.family, command.route.len, command.route.addr);
  entry.old_present = long_route_present(entry.route, entry.old_fwd);
  entry.new_present = command.opcode == OpRouteAdd ||
      (command.opcode == OpRouteModify && entry.old_present);
  entry.new_fwd = command.route.fwd;
  if (command.opcode == OpRouteAdd && entry.old_present) begin
    entry.new_present = 1'b1;
    entry.new_fwd = entry.old_fwd;
  end
  entry.issue_cycle = cycle;
  entry.done_cycle  = -1;
  long_log.push_back(entry);
  return entry;
endfunction

function automatic void long_complete(long_cmd_t command, long_log_entry entry, gbl_status_e status,
                                      longint done_cycle);
  string name;
  long_last_status = status;
  if (((command.accept >> int'(status)) & 1) == 0) begin
    long_cmd_errors++;
    tb_error($sformatf(
             {
               "%s: opcode %02h VRF %0d family %0d length %0d address %032h",
               " completed with status %02h, expected one of mask %04h"
             },
             command.label,
             command.opcode,
             command.route.vrf,
             command.route.family,
             command.route.len,
             command.route.addr,
             8'(status),
             command.accept
             ));
  end
  if (entry == null) return;
  entry.done_cycle = done_cycle;
  if (status != StOk) begin
    entry.new_present = entry.old_present;
    entry.new_fwd = entry.old_fwd;
    return;
  end

  // A failed command changes nothing, so the model follows the completion
  long_route_set(entry.route, entry.new_present, entry.new_fwd);
  if (!long_is_long(entry.route)) return;
  name = long_name(entry.route);
  if (command.opcode == OpRouteAdd && !entry.old_present) void'(long_places.place(entry.route));
  else if (command.opcode == OpRouteModify) long_places.set_fwd(name, entry.new_fwd);
  else if (command.opcode == OpRouteDelete || command.opcode == OpRoutePrune)
    long_places.remove(name);
endfunction

function automatic bit long_route_busy(long_cmd_t sent[$], long_cmd_t next);
  foreach (sent[i]) begin
    if (sent[i].route.vrf == next.route.vrf && sent[i].route.family == next.route.family &&
        sent[i].route.len == next.route.len && sent[i].route.addr == next.route.addr)
      return 1'b1;
  end
  return 1'b0;
endfunction

task automatic long_run_body(input string what);
  long_cmd_t           sent    [$];
  long_log_entry       entries [$];
  logic          [7:0] tags    [$];
  long_cmd_t           command;
  long_log_entry       entry;
  logic          [7:0] tag;
  tb_cpl               packet;
  while (long_cmd_q.size() != 0 || sent.size() != 0) begin
    while (long_cmd_q.size() != 0 && sent.size() < LongInFlight && !long_route_busy(
        sent, long_cmd_q[0]
    )) begin
      command = long_cmd_q.pop_front();
      if (command.label == "") command.label = what;
      tag = next_tag();
      entries.push_back(long_issue(command, tag));
      sent.push_back(command);
      tags.push_back(tag);
    end
    cpl_get(packet, 100000);
    command = sent.pop_front();
    entry = entries.pop_front();
    tag = tags.pop_front();
    if (packet == null) begin
      tb_error(
          $sformatf(
          "%s: no completion, %0d route commands dropped", what, long_cmd_q.size() + sent.size() + 1
          ));
      long_cmd_q.delete();
      if (entry != null) entry.done_cycle = cycle;
      foreach (entries[i]) if (entries[i] != null) entries[i].done_cycle = cycle;
      return;
    end
    if (packet.hdr.opcode != command.opcode || packet.hdr.tag != tag)
      tb_error($sformatf(
               "%s: completion opcode %02h tag %02h, expected opcode %02h tag %02h",
               what,
               packet.hdr.opcode,
               packet.hdr.tag,
               command.opcode,
               tag
               ));
    long_complete(command, entry, packet.hdr.status, packet.cycle);
  end
endtask

// Raw reads of long_raw_tables and long_raw_rows, up to 16 at a time
task automatic long_raw_body();
  int unsigned        sent_q [$];
  logic        [ 7:0] tag_q  [$];
  int unsigned        next;
  logic        [ 7:0] tag;
  logic        [63:0] payload[$];
  tb_cpl              packet;
  int unsigned        index;
  long_raw_words.delete();
  long_raw_status.delete();
  foreach (long_raw_tables[i]) begin
    long_raw_words.push_back('0);
    long_raw_status.push_back(gbl_status_e'(8'hFF));
  end
  next = 0;
  while (next < long_raw_tables.size() || sent_q.size() != 0) begin
    while (next < long_raw_tables.size() && sent_q.size() < LongInFlight) begin
      tag = next_tag();
      cmd_push(tb_header(
               OpRawRead, tag, 1'b0, tb_raw_arg(long_raw_tables[next], long_raw_rows[next], 2'd0)),
               payload);
      sent_q.push_back(next);
      tag_q.push_back(tag);
      next++;
    end
    cpl_get(packet, 100000);
    index = sent_q.pop_front();
    tag   = tag_q.pop_front();
    if (packet == null) begin
      tb_error("raw reads: no completion");
      return;
    end
    if (packet.hdr.opcode != OpRawRead || packet.hdr.tag != tag)
      tb_error($sformatf(
               "raw reads: completion opcode %02h tag %02h, expected tag %02h",
               packet.hdr.opcode,
               packet.hdr.tag,
               tag
               ));
    long_raw_status[index] = packet.hdr.status;
    long_raw_words[index]  = packet.word();
  end
endtask

// ---------------------------------------------------------------------------
// Table scans against the placement rule
// ---------------------------------------------------------------------------

function automatic bit long_word_clean(word_t word, int unsigned width, string where_text);
  if ((word >> width) != '0) begin
    tb_error($sformatf("%s: bits above the word width are set: %048h", where_text, word));
    return 1'b0;
  end
  if (^word != 1'b0) begin
    tb_error($sformatf("%s: word has bad parity: %048h", where_text, word));
    return 1'b0;
  end
  return 1'b1;
endfunction

// Decode one host way or ternary entry read; returns the route name or ""
function automatic string long_decode(int unsigned table_id, int unsigned row, word_t word,
                                      gbl_status_e status);
  gbl_host_way_t way;
  gbl_ternary_t  entry;
  long_route_t   value;
  string         name;
  string         where_text;
  int unsigned   bank;
  where_text = $sformatf("table %0d row %0d", table_id, row);
  if (status != StOk) begin
    tb_error($sformatf("%s: raw read status %02h", where_text, status));
    return "";
  end
  if (table_id == TblTernary) begin
    void'(long_word_clean(word, LongTernaryWidth, where_text));
    entry = gbl_ternary_t'(word[LongTernaryWidth-2:0]);
    if (!entry.valid) return "";
    if (entry.len <= V6AddrWidth || entry.len > 128) begin
      tb_error($sformatf("%s: ternary entry of length %0d", where_text, entry.len));
      return "";
    end
    value = long_route(entry.vrf, FamilyV6, entry.len, entry.addr, entry.fwd);
  end else begin
    void'(long_word_clean(word, LongHostWidth, where_text));
    way = gbl_host_way_t'(word[LongHostWidth-2:0]);
    if (!way.valid) return "";
    value = long_route(way.vrf, FamilyV6, 128, way.addr, way.fwd);
    bank  = (table_id - TblHost0) / LongWays;
    if (long_hash::set_of(way.vrf, way.addr, bank) != row)
      tb_error($sformatf(
               "%s: route %s belongs in bank %0d set %0d",
               where_text,
               long_name(
                   value
               ),
               bank,
               long_hash::set_of(
                   way.vrf, way.addr, bank
               )
               ));
  end
  name = long_name(value);
  if (!long_places.route.exists(name)) begin
    tb_error($sformatf("%s: holds route %s, which is not installed", where_text, name));
    return "";
  end
  if (long_places.route[name].fwd != value.fwd)
    tb_error($sformatf(
             "%s: route %s has forwarding %05h, expected %05h",
             where_text,
             name,
             value.fwd,
             long_places.route[name].fwd
             ));
  return name;
endfunction

function automatic void long_scan_enqueue(string name, ref bit scanned[int], ref int pending[$]);
  long_route_t value;
  int          set_id;
  if (!long_places.route.exists(name)) return;
  value = long_places.route[name];
  if (value.len != 128) return;
  for (int bank = 0; bank < 2; bank++) begin
    set_id = bank * HostSets + long_hash::set_of(value.vrf, value.addr, bank);
    if (!scanned.exists(set_id)) pending.push_back(set_id);
  end
endfunction

// Reads the ternary table and the sets in long_scan_q, following every route that moved
// to its other set. Where the rule fixed every place, each word must be as predicted.
// Afterwards the placement holds what was read.
task automatic long_scan_body(input string what);
  bit          scanned       [int];
  int          pending       [$];
  int          batch         [$];
  string       found_at      [int];
  int          found_slot    [string];
  bit          involved      [string];
  string       name;
  string       predicted;
  int          set_id;
  int          bank;
  int          set;
  int          slot;
  int unsigned errors_before;
  bit          exact;

  exact = long_places.exact;
  errors_before = tb_errors;

  // Ternary table
  long_raw_tables.delete();
  long_raw_rows.delete();
  for (int e = 0; e < TernaryEntries; e++) begin
    long_raw_tables.push_back(TblTernary);
    long_raw_rows.push_back(e);
  end
  long_raw_body();
  for (int e = 0; e < TernaryEntries; e++) begin
    name = long_decode(TblTernary, e, long_raw_words[e], long_raw_status[e]);
    predicted = long_places.entry_owner.exists(e) ? long_places.entry_owner[e] : "";
    if (exact && name != predicted)
      tb_error(
          $sformatf(
          "%s: ternary entry %0d holds '%s', the rule puts '%s' there", what, e, name, predicted));
    if (name != "") begin
      if (found_slot.exists(name)) tb_error($sformatf("%s: route %s stored twice", what, name));
      found_slot[name] = -1 - e;
      involved[name]   = 1'b1;
      long_scan_enqueue(name, scanned, pending);
    end
    if (predicted != "") involved[predicted] = 1'b1;
  end

  // Host sets, with every route that was placed by no rule followed to both of its sets
  foreach (long_places.where[route_name]) begin
    if (long_places.where[route_name] == LongUnknown) begin
      involved[route_name] = 1'b1;
      long_scan_enqueue(route_name, scanned, pending);
    end
  end
  foreach (long_scan_q[i]) pending.push_back(long_scan_q[i]);
  while (pending.size() != 0) begin
    batch.delete();
    long_raw_tables.delete();
    long_raw_rows.delete();
    while (pending.size() != 0) begin
      set_id = pending.pop_front();
      if (scanned.exists(set_id)) continue;
      scanned[set_id] = 1'b1;
      batch.push_back(set_id);
      for (int w = 0; w < LongWays; w++) begin
        long_raw_tables.push_back(TblHost0 + (set_id / HostSets) * LongWays + w);
        long_raw_rows.push_back(set_id % HostSets);
      end
    end
    long_raw_body();
    foreach (batch[b]) begin
      bank = batch[b] / HostSets;
      set  = batch[b] % HostSets;
      for (int w = 0; w < LongWays; w++) begin
        slot = long_place::slot(bank, set, w);
        name = long_decode(
            long_raw_tables[b*LongWays+w],
            set,
            long_raw_words[b*LongWays+w],
            long_raw_status[b*LongWays+w]
        );
        predicted = long_places.way_owner.exists(slot) ? long_places.way_owner[slot] : "";
        if (exact && name != predicted)
          tb_error($sformatf(
                   "%s: bank %0d set %0d way %0d holds '%s', the rule puts '%s' there",
                   what,
                   bank,
                   set,
                   w,
                   name,
                   predicted
                   ));
        if (name != "") begin
          if (found_slot.exists(name)) tb_error($sformatf("%s: route %s stored twice", what, name));
          found_slot[name] = slot;
          found_at[slot]   = name;
          if (!involved.exists(name)) begin
            involved[name] = 1'b1;
            long_scan_enqueue(name, scanned, pending);
          end
        end
        if (predicted != "" && !involved.exists(predicted)) begin
          involved[predicted] = 1'b1;
          long_scan_enqueue(predicted, scanned, pending);
        end
      end
    end
  end

  // Every route that was expected in the scanned words is there once
  foreach (involved[route_name]) begin
    if (!long_places.route.exists(route_name)) continue;
    if (!found_slot.exists(route_name))
      tb_error(
          $sformatf(
          "%s: installed route %s is in neither of its sets nor the ternary table", what, route_name
          ));
  end

  // The placement takes what was read
  foreach (scanned[scanned_set]) begin
    for (int w = 0; w < LongWays; w++) begin
      slot = long_place::slot(scanned_set / HostSets, scanned_set % HostSets, w);
      if (long_places.way_owner.exists(slot)) begin
        if (long_places.where.exists(
                long_places.way_owner[slot]
            ) && long_places.where[long_places.way_owner[slot]] == slot)
          long_places.where[long_places.way_owner[slot]] = LongUnknown;
        long_places.way_owner.delete(slot);
      end
    end
  end
  foreach (long_places.entry_owner[e]) begin
    if (long_places.where.exists(
            long_places.entry_owner[e]
        ) && long_places.where[long_places.entry_owner[e]] == -1 - e)
      long_places.where[long_places.entry_owner[e]] = LongUnknown;
  end
  long_places.entry_owner.delete();
  foreach (found_slot[route_name]) begin
    long_places.where[route_name] = found_slot[route_name];
    if (found_slot[route_name] >= 0) long_places.way_owner[found_slot[route_name]] = route_name;
    else long_places.entry_owner[-1-found_slot[route_name]] = route_name;
  end
  long_places.exact = long_places.unknown_count() == 0;
  tb_info($sformatf(
          "%s: scanned %0d host sets and %0d ternary entries, %0d routes found, %0s",
          what,
          scanned.num(),
          TernaryEntries,
          found_slot.num(),
          (tb_errors == errors_before) ? "as expected" : "with errors"
          ));
endtask

// ---------------------------------------------------------------------------
// Service process
// ---------------------------------------------------------------------------

typedef enum int {
  LongServeRun,
  LongServeScan,
  LongServeRaw
} long_serve_e;

long_serve_e long_serve_op;
string       long_serve_what;
int          long_serve_requests;
int          long_serve_done;

initial begin : long_server
  long_serve_requests = 0;
  long_serve_done = 0;
  forever begin
    wait (long_serve_requests != long_serve_done);
    case (long_serve_op)
      LongServeRun:  long_run_body(long_serve_what);
      LongServeScan: long_scan_body(long_serve_what);
      default:       long_raw_body();
    endcase
    long_serve_done++;
  end
end

task automatic long_serve(input long_serve_e op, input string what);
  long_serve_op   = op;
  long_serve_what = what;
  long_serve_requests++;
  wait (long_serve_done == long_serve_requests);
endtask

task automatic long_run(input string what);
  long_serve(LongServeRun, what);
endtask

// Sets as bank * HostSets + set; every route that moved is followed
task automatic long_scan(input string what, input int sets[$]);
  long_scan_q = sets;
  long_serve(LongServeScan, what);
endtask

task automatic long_scan_all(input string what);
  long_scan_q.delete();
  for (int s = 0; s < 2 * HostSets; s++) long_scan_q.push_back(s);
  long_serve(LongServeScan, what);
endtask

// Both sets of every installed host route
function automatic void long_host_sets(ref int sets[$]);
  bit seen[int];
  int set_id;
  sets.delete();
  foreach (long_places.route[name]) begin
    if (long_places.route[name].len != 128) continue;
    for (int bank = 0; bank < 2; bank++) begin
      set_id = bank * HostSets +
          long_hash::set_of(long_places.route[name].vrf, long_places.route[name].addr, bank);
      if (!seen.exists(set_id)) sets.push_back(set_id);
      seen[set_id] = 1'b1;
    end
  end
endfunction

task automatic long_scan_hosts(input string what);
  int sets[$];
  long_host_sets(sets);
  long_scan(what, sets);
endtask

task automatic long_raw_read(input int unsigned table_id, input int unsigned row,
                             output word_t word, output gbl_status_e status);
  long_raw_tables = {table_id};
  long_raw_rows   = {row};
  long_serve(LongServeRaw, "raw read");
  word   = long_raw_words[0];
  status = long_raw_status[0];
endtask

// ---------------------------------------------------------------------------
// Commands from the intended route set
// ---------------------------------------------------------------------------

function automatic void long_queue_cmd(logic [7:0] opcode, long_route_t route, int unsigned accept,
                                       string label = "");
  long_cmd_t command;
  command.opcode = opcode;
  command.route = route;
  command.fwd_high = '0;
  command.accept = accept;
  command.label = label;
  long_cmd_q.push_back(command);
endfunction

// An add or modify whose forwarding beat has one of bits 63:18 set
function automatic void long_queue_high(logic [7:0] opcode, long_route_t route,
                                        int unsigned high_bit, string label);
  long_queue_cmd(opcode, route, long_bit(StRange), label);
  long_cmd_q[$].fwd_high[high_bit] = 1'b1;
endfunction

function automatic int unsigned long_intent_ternary();
  int unsigned count;
  count = 0;
  foreach (long_intent[name])
  if (long_intent[name].len < 128 && long_is_long(long_intent[name])) count++;
  return count;
endfunction

function automatic void long_intent_drop(string name);
  long_intent.delete(name);
  foreach (long_intent_names[i]) begin
    if (long_intent_names[i] == name) begin
      long_intent_names.delete(i);
      break;
    end
  end
endfunction

// Queue a route command whose status follows from the routes queued before it. An accept
// mask other than zero replaces the derived status.
function automatic void long_queue(logic [7:0] opcode, long_route_t route, int unsigned accept = 0,
                                   string label = "");
  string name;
  bit    present;
  int unsigned derived;
  name = long_name(route);
  present = long_intent.exists(name);
  if (!long_tracked(route)) begin
    derived = long_bit(StRange);
  end else if (opcode == OpRouteAdd) begin
    derived = present ? long_bit(StExists) : long_bit(StOk);
    if (!present && long_is_long(
            route
        ) && route.len < 128 && long_intent_ternary() >= TernaryEntries)
      derived = long_bit(StNoSpace);
  end else begin
    derived = present ? long_bit(StOk) : long_bit(StNotFound);
  end
  if (accept == 0) accept = derived;

  // The intent follows the status the command is expected to give
  if (long_tracked(route) && ((accept >> int'(StOk)) & 1)) begin
    if (opcode == OpRouteAdd && !present) begin
      long_intent[name] = route;
      long_intent_names.push_back(name);
    end else if (opcode == OpRouteModify && present) begin
      long_intent[name].fwd = route.fwd;
    end else if ((opcode == OpRouteDelete || opcode == OpRoutePrune) && present) begin
      long_intent_drop(name);
    end
  end
  long_queue_cmd(opcode, route, accept, label);
endfunction

// ---------------------------------------------------------------------------
// Lookups under load
// ---------------------------------------------------------------------------

function automatic tb_lookup long_send(gbl_key_t key, string label = "");
  tb_lookup item;
  item = key_send(key);
  item.label = label;
  long_watch_q.push_back(item);
  return item;
endfunction

function automatic bit [127:0] long_key_addr(long_route_t route);
  if (route.len >= ref_max_len(route.family)) return route.addr;
  return lk_inside(route.family, route.len, route.addr);
endfunction

function automatic gbl_key_t long_pick_key();
  long_route_t route;
  bit [127:0] addr;
  int unsigned vrf;
  int unsigned pick;
  vrf  = (long_vrfs.size() == 0) ? 0 : long_vrfs[$urandom_range(long_vrfs.size()-1)];
  pick = $urandom_range(99);
  if (pick < long_feed_pool_pct && long_pool.size() != 0) begin
    route = long_pool[$urandom_range(long_pool.size()-1)];
    addr  = long_key_addr(route);
    // The neighbour of a host route, or the same address in another VRF
    case ($urandom_range(
        9
    ))
      0: addr[0] = ~addr[0];
      1: route.vrf = VrfWidth'(vrf);
      default: ;
    endcase
    return lk_key(route.vrf, route.family, addr);
  end
  if (pick < long_feed_pool_pct + 20 && long_trie_pool.size() != 0) begin
    route = long_trie_pool[$urandom_range(long_trie_pool.size()-1)];
    return lk_key(route.vrf, route.family, long_key_addr(route));
  end
  if (pick < 93) return lk_key(vrf, FamilyV6, lk_random_addr(FamilyV6));
  if (pick < 98 || VrfCount >= 1024) return lk_key(vrf, FamilyV4, lk_random_addr(FamilyV4));
  return lk_key(VrfCount + $urandom_range(1023 - VrfCount), FamilyV6, lk_random_addr(FamilyV6));
endfunction

initial begin : long_feeder
  seed_process(40);
  forever begin
    @(posedge clk_i);
    if (long_feed_on) begin
      while (key_q.size() < long_feed_depth) void'(long_send(long_pick_key(), "load"));
    end
  end
end

task automatic long_feed(input bit on);
  long_feed_on = on;
  if (!on) lk_wait(40000);
endtask

function automatic bit long_covers(long_route_t route, gbl_key_t key);
  if (route.vrf != key.vrf || route.family != key.family) return 1'b0;
  return ref_prefix_mask(route.family, route.len, key.dst_addr) == route.addr;
endfunction

function automatic gbl_result_t long_parity_result(gbl_key_t key);
  gbl_result_t result;
  result = '0;
  result.key_id = key.key_id;
  result.action = ActTrap;
  result.reason = RsnParity;
  return result;
endfunction

// Every result a lookup may give: routes whose command was in progress while it flew may be
// old or new, each on its own
function automatic void long_expect(tb_lookup item, ref gbl_result_t expected[$],
                                    ref gbl_result_t care[$]);
  gbl_key_t    key;
  int          index         [string];
  long_route_t routes        [$];
  int          counts        [$];
  // Value k of route r at r * 64 + k
  bit          presents      [int];
  gbl_fwd_t    fwds          [int];
  bit          now_present   [$];
  gbl_fwd_t    now_fwd       [$];
  int          which;
  int          combos;
  int          digit;
  int          choice;
  gbl_fwd_t    fwd;
  gbl_result_t result;
  bit          strict_parity;
  bit          loose_parity;
  int unsigned set0;
  int unsigned set1;

  key = item.key;
  expected.delete();
  care.delete();
  foreach (long_log[i]) begin
    if (long_log[i].done_cycle >= 0 && long_log[i].done_cycle < item.accept_cycle) continue;
    if (!long_covers(long_log[i].route, key)) continue;
    if (!index.exists(long_log[i].name)) begin
      which = routes.size();
      index[long_log[i].name] = which;
      routes.push_back(long_log[i].route);
      presents[which*64] = long_log[i].old_present;
      fwds[which*64] = long_log[i].old_fwd;
      counts.push_back(1);
    end
    which = index[long_log[i].name];
    if (long_log[i].issue_cycle <= item.done_cycle && counts[which] < 64) begin
      presents[which*64+counts[which]] = long_log[i].new_present;
      fwds[which*64+counts[which]] = long_log[i].new_fwd;
      counts[which]++;
    end
  end

  combos = 1;
  foreach (routes[r]) begin
    now_present.push_back(long_route_present(routes[r], fwd));
    now_fwd.push_back(fwd);
    if (combos < 256) combos *= counts[r];
  end
  for (int c = 0; c < combos; c++) begin
    digit = c;
    foreach (routes[r]) begin
      choice = digit % counts[r];
      digit  = digit / counts[r];
      long_route_set(routes[r], presents[r*64+choice], fwds[r*64+choice]);
    end
    expected.push_back(lk_model.predict(key, lk_live));
    care.push_back(lk_model.last_care);
  end
  foreach (routes[r]) long_route_set(routes[r], now_present[r], now_fwd[r]);

  // Injected parity errors
  if (int'(key.vrf) >= VrfCount) return;
  strict_parity = 1'b0;
  loose_parity  = 1'b0;
  // Which host sets an IPv4 lookup reads, if any, is not specified
  if (long_bad_set.num() != 0) begin
    set0 = long_hash::set_of(key.vrf, key.dst_addr, 0);
    set1 = long_hash::set_of(key.vrf, key.dst_addr, 1);
    if (key.family == FamilyV4) loose_parity = 1'b1;
    else if (long_bad_set.exists(set0) || long_bad_set.exists(HostSets + set1))
      strict_parity = 1'b1;
  end
  foreach (long_bad_entry[e]) begin
    if (long_covers(long_bad_entry[e], key)) strict_parity = 1'b1;
    else loose_parity = 1'b1;
  end
  if (strict_parity) begin
    expected.delete();
    care.delete();
  end
  if (strict_parity || loose_parity) begin
    expected.push_back(long_parity_result(key));
    care.push_back('1);
  end
endfunction

function automatic void long_check_item(tb_lookup item);
  gbl_result_t expected[$];
  gbl_result_t care    [$];
  bit          matched;
  long_expect(item, expected, care);
  matched = 1'b0;
  foreach (expected[i]) if (((item.result ^ expected[i]) & care[i]) == '0) matched = 1'b1;
  long_checked++;
  if (!matched) begin
    tb_error($sformatf(
             {
               "%s: key VRF %0d family %0d dst %032h accepted at %0d, result at %0d\n",
               "    got      %s\n    expected %s%s"
             },
             item.label,
             item.key.vrf,
             item.key.family,
             item.key.dst_addr,
             item.accept_cycle,
             item.done_cycle,
             tb_result_str(
                 item.result
             ),
             tb_result_str(
                 expected[0]
             ),
             (expected.size() > 1) ? $sformatf(
                 " (or %0d others)", expected.size() - 1
             ) : ""
             ));
    return;
  end
  if (item.result.action != ActTrap || item.result.reason != RsnParity)
    long_by_source[item.result.match_src]++;
  else if (expected.size() == 1) long_parity_traps++;
  else long_loose_traps++;
endfunction

// Command entries that every remaining lookup has seen completed are dropped
function automatic void long_log_trim();
  longint oldest;
  oldest = cycle;
  if (long_watch_q.size() != 0 && long_watch_q[0].accept_cycle >= 0)
    oldest = long_watch_q[0].accept_cycle;
  while (long_log.size() != 0 && long_log[0].done_cycle >= 0 && long_log[0].done_cycle < oldest)
  void'(long_log.pop_front());
endfunction

always @(posedge clk_i) begin : long_checker
  while (long_watch_q.size() != 0 && long_watch_q[0].done_cycle >= 0)
  long_check_item(long_watch_q.pop_front());
  long_log_trim();
end

// ---------------------------------------------------------------------------
// Set-up
// ---------------------------------------------------------------------------

// The testbench's CRC against values from Python's zlib.crc32
function automatic void long_check_crc();
  lk_check(long_hash::crc(0, '0) == 32'h671B_CF4D, "CRC-32 of the zero string");
  lk_check(long_hash::crc(1, 128'h2001_0DB8_0000_0000_0000_0000_0000_0001) == 32'h7394_FF03,
           "CRC-32 of VRF 1, 2001:db8::1");
  lk_check(long_hash::crc(1023, '1) == 32'h462F_A92E, "CRC-32 of VRF 1023, all ones");
  lk_check(long_hash::crc(37, 128'h0123_4567_89AB_CDEF_0FED_CBA9_8765_4321) == 32'h6F40_7FBB,
           "CRC-32 of VRF 37");
endfunction

function automatic void long_setup();
  lk_setup();
  lk_model.long_prefix_built = 1'b1;
  log_results = 1'b0;
  long_places = new();
  long_cmd_q.delete();
  long_log.delete();
  long_intent.delete();
  long_intent_names.delete();
  long_pool.delete();
  long_trie_pool.delete();
  long_vrfs.delete();
  long_bad_set.delete();
  long_bad_entry.delete();
  long_check_crc();
  for (int n = 1; n <= LongNexthops; n++)
  lk_model.nexthop[n] = lk_hop($urandom_range(PortCount - 1), $urandom, $urandom);
endfunction

// Trie routes by route commands when the route engine answers, else as a raw image
task automatic long_load_trie(input long_route_t trie[$]);
  long_trie_pool = trie;
  foreach (lk_model.nexthop[n]) lk_queue_nexthop(n, lk_model.nexthop[n]);
  lk_run_cmds("next hops");
  if (trie.size() == 0) return;
  long_queue(OpRouteAdd, trie[0], long_bit(StOk) | long_bit(StNotSupported), "route engine probe");
  long_run("route engine probe");
  long_engine = long_last_status == StOk;
  if (long_engine) begin
    for (int i = 1; i < trie.size(); i++) long_queue(OpRouteAdd, trie[i], 0, "trie routes");
    long_run("trie routes");
  end else begin
    long_intent_drop(long_name(trie[0]));
    foreach (trie[i]) begin
      lk_model.add_route(trie[i].vrf, trie[i].family, trie[i].len, trie[i].addr, trie[i].fwd);
      long_intent[long_name(trie[i])] = trie[i];
    end
    lk_image.clear();
    lk_image.build_trie();
    lk_image.emit_trie();
    lk_check(lk_image.overflow == 0, "trie image does not fit the build");
    foreach (lk_image.writes[i])
    lk_queue_raw(lk_image.writes[i].table_id, lk_image.writes[i].row, lk_image.writes[i].word,
                 lk_image.writes[i].parity_mode);
    lk_run_cmds("trie image");
  end
  tb_info(
      $sformatf(
      "%0d trie routes loaded %s", trie.size(), long_engine ? "by route commands" : "as a raw image"
      ));
endtask

// Default routes and random prefixes to /64 in the given VRFs, and a few IPv4 ones
function automatic void long_trie_routes(int unsigned vrfs[$], int unsigned per_vrf,
                                         ref long_route_t trie[$]);
  int unsigned len;
  trie.delete();
  foreach (vrfs[v]) begin
    trie.push_back(long_route(vrfs[v], FamilyV6, 0, '0, long_random_fwd()));
    trie.push_back(long_route(vrfs[v], FamilyV4, 0, '0, long_random_fwd()));
    for (int k = 0; k < int'(per_vrf); k++) begin
      len = (k % 4 == 0) ? 64 : 8 + $urandom_range(56);
      trie.push_back(long_route(vrfs[v], FamilyV6, len, lk_random_addr(FamilyV6), long_random_fwd()
                     ));
    end
    for (int k = 0; k < 4; k++)
    trie.push_back(long_route(
                   vrfs[v], FamilyV4, 8 + 4 * k, lk_random_addr(FamilyV4), long_random_fwd()));
  end
endfunction

// Every installed long route, its neighbour and the same address in another VRF
task automatic long_check_all(input string what);
  long_route_t value;
  bit [127:0] addr;
  foreach (long_places.route[name]) begin
    value = long_places.route[name];
    addr  = long_key_addr(value);
    void'(long_send(lk_key(value.vrf, FamilyV6, addr), what));
    if ($urandom_range(3) == 0) begin
      addr[0] = ~addr[0];
      void'(long_send(lk_key(value.vrf, FamilyV6, addr), what));
    end
  end
  lk_wait(200000);
  while (long_watch_q.size() != 0) @(posedge clk_i);
endtask

function automatic void long_reset_counts();
  long_checked = 0;
  long_parity_traps = 0;
  long_loose_traps = 0;
  foreach (long_by_source[s]) long_by_source[s] = 0;
endfunction

function automatic void long_require(gbl_match_src_e source, longint least, string what);
  lk_check(long_by_source[source] >= least, $sformatf(
           "%s: %0d results from match source %0d, the test needs at least %0d",
           what,
           long_by_source[source],
           source,
           least
           ));
endfunction

task automatic long_finish(input string what);
  long_feed_on = 1'b0;
  lk_wait(200000);
  while (long_watch_q.size() != 0) @(posedge clk_i);
  $display("LONG %s: %0d lookups checked; by source none %0d trie %0d ternary %0d host %0d", what,
           long_checked, long_by_source[0], long_by_source[1], long_by_source[2],
           long_by_source[3]);
  $display("LONG %s: parity traps %0d (%0d where either was allowed); %0d ways, %0d entries used",
           what, long_parity_traps, long_loose_traps, long_places.way_owner.num(),
           long_places.entry_owner.num());
  lk_outcomes();
  lk_flush_errors();
endtask

// Parity log and interrupt cleared, miss action kept
task automatic long_clear_perr();
  lk_reg_write(RegCtrl, 32'h8000_0000 | {16'b0, lk_model.miss_code, 7'b0, lk_model.miss_trap});
  lk_reg_write(RegIntStatus, 32'(1) << IrqParity);
endtask

task automatic long_check_perr(input int unsigned table_id, input int unsigned row,
                               input string what);
  logic [31:0] value;
  lk_reg_read(RegPerrLog, value);
  lk_check(value[31] && value[4:0] == 5'(table_id), $sformatf(
           "%s: PERR_LOG %08h, expected valid with table %0d", what, value, table_id));
  lk_reg_read(RegPerrAddr, value);
  lk_check(value == row, $sformatf("%s: PERR_ADDR %0d, expected row %0d", what, value, row));
  lk_reg_read(RegPerrCount, value);
  lk_check(value != 0, $sformatf("%s: PERR_COUNT is zero after a parity trap", what));
  lk_reg_read(RegIntStatus, value);
  lk_check(value[IrqParity], $sformatf("%s: INT_STATUS %08h without the parity bit", what, value));
endtask

// ---------------------------------------------------------------------------
// Ranking of host, ternary and trie matches
// ---------------------------------------------------------------------------

task automatic test_long_ranking();
  long_route_t trie[$];
  long_route_t p48, p64;
  long_route_t t65, t96, t120, t127, t100, t90;
  long_route_t host, host2, host3, other_t96, other_host;
  int unsigned vrf;
  int unsigned other_vrf;
  int e1, e2, e3;
  gbl_key_t key;

  long_setup();
  vrf = 5;
  other_vrf = 6;
  long_vrfs = {vrf, other_vrf, 7};

  // Trie: defaults, a /48 and a /64 under it
  p48 = long_route(vrf, FamilyV6, 48, 128'h2001_0DB8_00AA << 80, tb_fwd(FwdNexthop, 2));
  p64 = long_route(vrf, FamilyV6, 64, 128'h2001_0DB8_00AA_0001 << 64, tb_fwd(FwdNexthop, 3));
  trie = {
    long_route(vrf, FamilyV6, 0, '0, tb_fwd(FwdNexthop, 1)),
    p48,
    p64,
    long_route(vrf, FamilyV4, 0, '0, tb_fwd(FwdNexthop, 4)),
    long_route(vrf, FamilyV4, 24, 128'hC0A8_0100, tb_fwd(FwdNexthop, 5)),
    long_route(other_vrf, FamilyV6, 0, '0, tb_fwd(FwdNexthop, 6))
  };
  long_load_trie(trie);

  // Nested long prefixes under the /64, added out of length order so that the longest
  // match is not the lowest entry
  t65 = long_route(vrf, FamilyV6, 65, p64.addr, tb_fwd(FwdNexthop, 7));
  t96 = long_route(vrf, FamilyV6, 96, p64.addr | 128'h1234_5678 << 32, tb_fwd(FwdNexthop, 8));
  t120 = long_route(vrf, FamilyV6, 120, t96.addr | 128'h00AB_CD00, tb_fwd(FwdNexthop, 9));
  t127 = long_route(vrf, FamilyV6, 127, t120.addr | 128'h0000_0042, tb_fwd(FwdNexthop, 10));
  host = long_route(vrf, FamilyV6, 128, t127.addr | 128'h1, tb_fwd(FwdNexthop, 11));
  host2 = long_route(vrf, FamilyV6, 128, t120.addr | 128'h10, tb_fwd_special(1'b1, 8'h42));
  host3 = long_route(vrf, FamilyV6, 128, t96.addr | 128'h7700_0000, tb_fwd_special(1'b0, 8'h17));
  other_t96 = long_route(other_vrf, FamilyV6, 96, t96.addr, tb_fwd(FwdNexthop, 12));
  other_host = long_route(other_vrf, FamilyV6, 128, host.addr, tb_fwd(FwdNexthop, 13));
  long_queue(OpRouteAdd, t96);
  long_queue(OpRouteAdd, t127);
  long_queue(OpRouteAdd, t65);
  long_queue(OpRouteAdd, t120);
  long_queue(OpRouteAdd, host);
  long_queue(OpRouteAdd, host2);
  long_queue(OpRouteAdd, host3);
  long_queue(OpRouteAdd, other_t96);
  long_queue(OpRouteAdd, other_host);
  long_run("nested routes");
  long_pool = {t65, t96, t120, t127, host, host2, host3, other_t96, other_host, p48, p64};

  // Quiet checks of each level, then the same under load
  for (int k = 0; k < 8; k++) begin
    void'(long_send(lk_key(vrf, FamilyV6, host.addr), "host over ternary and trie"));
    void'(long_send(lk_key(vrf, FamilyV6, host.addr ^ 128'h1), "neighbour gets the /127"));
    void'(long_send(lk_key(vrf, FamilyV6, host2.addr), "host trap route"));
    void'(long_send(lk_key(vrf, FamilyV6, host3.addr), "host drop route"));
    void'(long_send(lk_key(vrf, FamilyV6, lk_inside(FamilyV6, 120, t120.addr)), "/120"));
    void'(long_send(lk_key(vrf, FamilyV6, lk_inside(FamilyV6, 96, t96.addr)), "/96"));
    void'(long_send(lk_key(vrf, FamilyV6, lk_inside(FamilyV6, 65, t65.addr)), "/65 over /64"));
    void'(long_send(lk_key(vrf, FamilyV6, t65.addr ^ (128'h1 << 62)), "/64 beside the /65"));
    void'(long_send(lk_key(other_vrf, FamilyV6, host.addr), "other VRF host"));
    void'(long_send(lk_key(other_vrf, FamilyV6, t96.addr ^ 128'h5), "other VRF /96"));
    void'(long_send(lk_key(7, FamilyV6, host.addr), "VRF without routes"));
    // An IPv4 key carries the host route's bits; only bits 31:0 count
    key = lk_key(vrf, FamilyV4, host.addr);
    void'(long_send(key, "IPv4 key with an IPv6 host address"));
  end
  lk_wait();
  long_feed(1'b1);
  repeat (2000) @(posedge clk_i);
  long_feed(1'b0);
  long_require(SrcHost, 20, "ranking");
  long_require(SrcTernary, 20, "ranking");
  long_require(SrcTrie, 20, "ranking");

  // Ternary entries in the order they were added
  long_scan_hosts("ranking");

  // Remove the longer matches one at a time under load
  long_feed(1'b1);
  long_queue(OpRouteDelete, host);
  long_run("host deleted");
  long_queue(OpRouteDelete, t127);
  long_run("/127 deleted");
  t120.fwd = tb_fwd(FwdNexthop, 14);
  long_queue(OpRouteModify, t120);
  long_run("/120 modified");
  long_queue(OpRouteDelete, t96);
  long_run("/96 deleted");
  repeat (500) @(posedge clk_i);
  long_queue(OpRouteAdd, t127);
  long_queue(OpRouteAdd, t96);
  long_queue(OpRouteAdd, host);
  long_run("added again");
  repeat (1000) @(posedge clk_i);
  long_feed(1'b0);

  // The freed entries were taken again from the lowest
  long_scan_hosts("ranking after changes");

  // Two equal raw entries: the lower one wins, and a shorter one above them loses
  e1 = long_places.free_entry();
  long_places.entry_owner[e1] = "raw tie low";
  e2 = long_places.free_entry();
  long_places.entry_owner[e2] = "raw tie high";
  e3 = long_places.free_entry();
  long_places.entry_owner[e3] = "raw shorter";
  t100 = long_route(vrf, FamilyV6, 100, t96.addr | (128'hA << 28), tb_fwd(FwdNexthop, 15));
  t90 = long_route(vrf, FamilyV6, 90, t96.addr, tb_fwd(FwdNexthop, 17));
  lk_queue_raw(TblTernary, e3, long_place::entry_word(t90), RawParityCompute);
  lk_queue_raw(TblTernary, e2, long_place::entry_word(
               long_route(vrf, FamilyV6, 100, t100.addr, tb_fwd(FwdNexthop, 16))),
               RawParityCompute);
  lk_queue_raw(TblTernary, e1, long_place::entry_word(t100), RawParityCompute);
  lk_run_cmds("ternary tie");
  lk_model.add_route(vrf, FamilyV6, 100, t100.addr, t100.fwd);
  lk_model.add_route(vrf, FamilyV6, 90, t90.addr, t90.fwd);
  for (int k = 0; k < 40; k++) begin
    void'(long_send(
        lk_key(vrf, FamilyV6, lk_inside(FamilyV6, 100, t100.addr)), "tie, lowest entry"
    ));
    void'(long_send(lk_key(vrf, FamilyV6, t96.addr | (128'h5 << 28)), "/96 over the raw /90"));
    void'(long_send(lk_key(vrf, FamilyV6, t90.addr ^ (128'h1 << 33)), "raw /90"));
    void'(long_send(lk_key(vrf, FamilyV6, host.addr), "host over the tie"));
  end
  lk_wait();
  long_finish("ranking");
endtask

// ---------------------------------------------------------------------------
// Statuses
// ---------------------------------------------------------------------------

task automatic test_long_status();
  long_route_t trie  [$];
  long_route_t routes[$];
  long_route_t value;
  int unsigned vrf;

  long_setup();
  vrf = 3;
  long_vrfs = {vrf, 4};
  trie = {
    long_route(vrf, FamilyV6, 0, '0, tb_fwd(FwdNexthop, 1)),
    long_route(vrf, FamilyV6, 64, 128'h2001_0DB8_0000_0009 << 64, tb_fwd(FwdNexthop, 2))
  };
  long_load_trie(trie);
  long_feed(1'b1);

  // Lengths 65, 127 and 128 and a few between
  routes.push_back(long_route(
                   vrf, FamilyV6, 65, trie[1].addr | (128'h1 << 63), tb_fwd(FwdNexthop, 3)));
  routes.push_back(long_route(vrf, FamilyV6, 66, lk_random_addr(FamilyV6), tb_fwd(FwdNexthop, 4)));
  routes.push_back(long_route(vrf, FamilyV6, 100, lk_random_addr(FamilyV6), tb_fwd(FwdNexthop, 5)));
  routes.push_back(long_route(vrf, FamilyV6, 127, lk_random_addr(FamilyV6), tb_fwd(FwdNexthop, 6)));
  routes.push_back(long_route(vrf, FamilyV6, 128, lk_random_addr(FamilyV6), tb_fwd(FwdNexthop, 7)));
  routes.push_back(long_route(vrf, FamilyV6, 128, trie[1].addr | 128'h99, tb_fwd(FwdNexthop, 8)));
  routes.push_back(long_route(4, FamilyV6, 128, lk_random_addr(FamilyV6), tb_fwd(FwdNexthop, 9)));
  routes.push_back(long_route(
                   VrfCount - 1, FamilyV6, 128, lk_random_addr(FamilyV6), tb_fwd(FwdNexthop, 10)));
  foreach (routes[i]) long_queue(OpRouteAdd, routes[i]);
  long_run("adds");
  long_pool = routes;

  // Exists, with another forwarding that must not be taken
  foreach (routes[i]) begin
    value = routes[i];
    value.fwd = tb_fwd(FwdNexthop, 20);
    long_queue(OpRouteAdd, value);
  end
  // Address bits beyond the length are ignored, so this is the same /100
  value = routes[2];
  value.addr = routes[2].addr | 128'h3;
  long_queue_cmd(OpRouteAdd, value, long_bit(StExists), "same /100, host bits set");
  long_run("exists");

  // Not found: absent routes, and a present address under another length or VRF
  for (int k = 0; k < 6; k++) begin
    value = long_route(vrf, FamilyV6, 65 + $urandom_range(63), lk_random_addr(FamilyV6),
                       tb_fwd(FwdNexthop, 21));
    long_queue(OpRouteDelete, value);
    long_queue(OpRouteModify, value);
  end
  value = routes[4];
  value.len = 127;
  value.addr = ref_prefix_mask(FamilyV6, 127, value.addr);
  long_queue(OpRouteDelete, value);
  value = routes[4];
  value.vrf = 4;
  long_queue(OpRouteDelete, value);
  long_queue(OpRouteModify, value);
  long_run("not found");

  // Range: lengths above 128, VRFs out of range, IPv4 lengths above 32
  for (int k = 0; k < 4; k++) begin
    value = long_route(
        vrf,
        FamilyV6,
        (k == 0) ? 129 : (k == 1) ? 130 : (k == 2) ? 200 : 255,
        lk_random_addr(
            FamilyV6
        ),
        tb_fwd(
            FwdNexthop, 22)
    );
    long_queue_cmd(OpRouteAdd, value, long_bit(StRange), "length above 128");
    long_queue_cmd(OpRouteDelete, value, long_bit(StRange), "length above 128");
    long_queue_cmd(OpRouteModify, value, long_bit(StRange), "length above 128");
  end
  for (int k = 0; k < 3; k++) begin
    value = long_route(
        vrf,
        FamilyV4,
        (k == 0) ? 33 : (k == 1) ? 100 : 128,
        lk_random_addr(
            FamilyV6
        ),
        tb_fwd(
            FwdNexthop, 23)
    );
    long_queue_cmd(OpRouteAdd, value, long_bit(StRange), "IPv4 length above 32");
  end
  if (VrfCount < 1024) begin
    for (int k = 0; k < 3; k++) begin
      value = long_route(
          (k == 0) ? VrfCount : (k == 1) ? VrfCount + 1 : 1023,
          FamilyV6,
          (k == 2) ? 100 : 128,
          lk_random_addr(
              FamilyV6
          ),
          tb_fwd(
              FwdNexthop, 24)
      );
      long_queue_cmd(OpRouteAdd, value, long_bit(StRange), "VRF out of range");
      long_queue_cmd(OpRouteDelete, value, long_bit(StRange), "VRF out of range");
    end
  end else begin
    tb_info("every 10-bit VRF is in range in this build, so no VRF range case is run");
  end
  // Forwarding beat bits 63:18: range ranks above exists and not found, and nothing changes
  foreach (routes[i]) begin
    value = routes[i];
    value.fwd = tb_fwd(FwdNexthop, 25);
    long_queue_high(OpRouteAdd, value, FwdWidth + $urandom_range(63 - FwdWidth),
                    "present route, forwarding bits 63:18");
    long_queue_high(OpRouteModify, value, (i % 2) ? 63 : FwdWidth,
                    "present route, forwarding bits 63:18");
  end
  for (int k = 0; k < 4; k++) begin
    value = long_route(vrf, FamilyV6, (k < 2) ? 128 : 70 + k, lk_random_addr(FamilyV6),
                       tb_fwd(FwdNexthop, 26));
    long_queue_high(OpRouteAdd, value, FwdWidth + $urandom_range(63 - FwdWidth),
                    "absent route, forwarding bits 63:18");
    long_queue_high(OpRouteModify, value, FwdWidth + $urandom_range(63 - FwdWidth),
                    "absent route, forwarding bits 63:18");
  end
  long_run("range");

  // Modify, delete, add again
  foreach (routes[i]) begin
    value = routes[i];
    value.fwd = tb_fwd(FwdNexthop, 30 + i);
    long_queue(OpRouteModify, value);
  end
  long_run("modify");
  long_queue(OpRouteDelete, routes[0]);
  long_queue(OpRouteDelete, routes[5]);
  long_queue(OpRouteDelete, routes[3]);
  long_run("delete");
  long_queue(OpRouteDelete, routes[0]);
  long_queue(OpRouteAdd, routes[5]);
  long_queue(OpRouteAdd, routes[0]);
  long_queue(OpRouteDelete, routes[5]);
  long_run("delete and add on consecutive commands");
  repeat (500) @(posedge clk_i);
  long_feed(1'b0);
  long_check_all("status end");
  long_scan_hosts("status end");
  lk_check(long_cmd_errors == 0, $sformatf("%0d commands gave an unexpected status", long_cmd_errors
           ));
  long_finish("status");
endtask

// ---------------------------------------------------------------------------
// Random long routes over trie routes under full load
// ---------------------------------------------------------------------------

function automatic bit [VrfWidth-1:0] long_any_vrf();
  return VrfWidth'(long_vrfs[$urandom_range(long_vrfs.size()-1)]);
endfunction

function automatic long_route_t long_any_intent();
  return long_intent[long_intent_names[$urandom_range(long_intent_names.size()-1)]];
endfunction

// One random route command: mostly new host and ternary routes, often under an installed
// prefix, then changes of installed ones, absent routes and out-of-range fields. With the
// route engine in place, trie routes change too.
function automatic void long_random_command();
  long_route_t value;
  long_route_t base;
  int unsigned pick;
  bit [127:0] addr;
  pick = $urandom_range(99);
  base = (long_intent_names.size() == 0) ? long_route(0, FamilyV4, 0, '0, '0) : long_any_intent();
  if (pick < 40 || long_intent_names.size() < 8) begin
    value = long_route(long_any_vrf(), FamilyV6, 128, lk_random_addr(FamilyV6), long_random_fwd());
    if ($urandom_range(2) == 0 && base.family == FamilyV6 && base.len < 128) begin
      value.vrf  = base.vrf;
      value.addr = lk_inside(FamilyV6, base.len, base.addr);
    end
    long_queue(OpRouteAdd, value);
    long_pool.push_back(value);
  end else if (pick < 55) begin
    if (long_intent_ternary() >= TernaryEntries - 4) return;
    value = long_route(
        long_any_vrf(),
        FamilyV6,
        65 + $urandom_range(
            62
        ),
        lk_random_addr(
            FamilyV6
        ),
        long_random_fwd()
    );
    if ($urandom_range(1) == 0 && base.family == FamilyV6 && base.len < value.len) begin
      value.vrf  = base.vrf;
      value.addr = ref_prefix_mask(FamilyV6, value.len, lk_inside(FamilyV6, base.len, base.addr));
    end
    long_queue(OpRouteAdd, value);
    long_pool.push_back(value);
  end else if (pick < 85) begin
    value = base;
    if (!long_is_long(value) && !(long_engine && value.len != 0)) return;
    case ($urandom_range(
        6
    ))
      0, 1, 2: long_queue(OpRouteDelete, value);
      3, 4: begin
        value.fwd = long_random_fwd();
        long_queue(OpRouteModify, value);
      end
      5: begin
        value.fwd = long_random_fwd();
        long_queue(OpRouteAdd, value);
      end
      default: long_queue((value.len == 128) ? OpRoutePrune : OpRouteDelete, value);
    endcase
  end else if (pick < 90) begin
    if (!long_engine) return;
    addr  = (base.family == FamilyV6) ? base.addr : lk_random_addr(FamilyV6);
    value = long_route(long_any_vrf(), FamilyV6, 1 + $urandom_range(63), addr, long_random_fwd());
    long_queue(OpRouteAdd, value);
    long_trie_pool.push_back(value);
  end else if (pick < 95) begin
    value = long_route(
        long_any_vrf(),
        FamilyV6,
        65 + $urandom_range(
            63
        ),
        lk_random_addr(
            FamilyV6
        ),
        long_random_fwd()
    );
    long_queue((pick % 2) ? OpRouteDelete : OpRouteModify, value);
  end else begin
    value = long_route(
        long_any_vrf(),
        FamilyV6,
        129 + $urandom_range(
            126
        ),
        lk_random_addr(
            FamilyV6
        ),
        long_random_fwd()
    );
    if (VrfCount < 1024 && pick == 99) begin
      value.vrf = VrfWidth'(VrfCount + $urandom_range(1023 - VrfCount));
      value.len = 65 + $urandom_range(63);
    end
    long_queue(OpRouteAdd, value);
  end
endfunction

task automatic test_long_random();
  long_route_t trie[$];
  int unsigned ops;

  long_setup();
  long_vrfs = {0, 1, 2, VrfCount - 1};
  long_trie_routes(long_vrfs, 24, trie);
  long_load_trie(trie);
  if (!$value$plusargs("LONG_OPS=%d", ops)) ops = 1500;
  long_feed(1'b1);
  for (int n = 0; n < int'(ops); n++) begin
    long_random_command();
    if (long_cmd_q.size() >= 48) long_run("random commands");
  end
  long_run("random commands");
  repeat (500) @(posedge clk_i);
  long_feed(1'b0);
  long_check_all("random end");
  long_scan_all("random end");
  lk_check(long_cmd_errors == 0, $sformatf("%0d commands gave an unexpected status", long_cmd_errors
           ));
  long_require(SrcHost, 200, "random");
  long_require(SrcTernary, 50, "random");
  long_require(SrcTrie, 200, "random");
  long_finish("random");
endtask

// ---------------------------------------------------------------------------
// Host table filled to the stated capacity
// ---------------------------------------------------------------------------

task automatic test_long_capacity();
  long_route_t trie      [$];
  long_route_t value;
  int unsigned vrf_count;
  int unsigned count;
  longint      start;

  long_setup();
  vrf_count = (VrfCount < 16) ? VrfCount : 16;
  for (int v = 0; v < int'(vrf_count); v++) long_vrfs.push_back(v * (VrfCount / vrf_count));
  long_trie_routes(long_vrfs, 2, trie);
  long_load_trie(trie);
  if (!$value$plusargs("LONG_FILL=%d", count)) count = LongHostCapacity;

  // Host routes in random VRFs with random addresses, under full load
  start = cycle;
  long_feed_pool_pct = 70;
  long_feed(1'b1);
  for (int n = 0; n < int'(count); n++) begin
    value = long_route(
        long_vrfs[$urandom_range(
            long_vrfs.size()-1
        )],
        FamilyV6,
        128,
        lk_random_addr(
            FamilyV6
        ),
        long_random_fwd()
    );
    if (long_intent.exists(long_name(value))) begin
      n--;
      continue;
    end
    long_queue(OpRouteAdd, value, 0, "fill");
    long_pool.push_back(value);
    if (long_cmd_q.size() >= 64) long_run("fill");
  end
  long_run("fill");
  long_feed(1'b0);
  tb_info($sformatf(
          {
            "fill: %0d host routes added in %0d clocks under full load,",
            " %0d adds found both sets full by the rule"
          },
          count,
          cycle - start,
          long_places.both_full
          ));
  $display("CAPACITY host routes: %0d of %0d added with %0d failures in %0d clocks (stated %0d)",
           count - long_cmd_errors, count, long_cmd_errors, cycle - start, LongHostCapacity);
  lk_check(long_cmd_errors == 0, $sformatf("fill: %0d adds failed", long_cmd_errors));
  lk_check(long_places.way_owner.num() + long_places.entry_owner.num() == count, $sformatf(
           "fill: %0d host ways and %0d ternary entries in use for %0d routes",
           long_places.way_owner.num(),
           long_places.entry_owner.num(),
           count
           ));

  // Every route is found, and every word is where the rule puts it
  long_reset_counts();
  long_check_all("every route after the fill");
  long_require(SrcHost, count, "every route after the fill");
  long_scan_all("fill");
  long_finish("capacity");
endtask

// ---------------------------------------------------------------------------
// Moves between the two sets, overflow into the ternary table, no space
// ---------------------------------------------------------------------------

task automatic test_long_moves();
  long_route_t trie[$];
  long_route_t value;
  long_route_t fillers[$];
  long_route_t movers[$];
  long_route_t blockers[$];
  long_route_t newcomers[$];
  long_route_t ternaries[$];
  int unsigned vrf;
  int unsigned set_a, set_b, set_f, set_g;
  int unsigned        set_bi   [4];
  int                 scan_sets[$];
  bit          [95:0] high;
  int unsigned        free;
  int unsigned        no_space;

  long_setup();
  vrf = 9 % VrfCount;
  long_vrfs = {vrf};
  trie = {
    long_route(vrf, FamilyV6, 0, '0, tb_fwd(FwdNexthop, 1)),
    long_route(vrf, FamilyV6, 64, 128'h2001_0DB8_0000_0077 << 64, tb_fwd(FwdNexthop, 2))
  };
  long_load_trie(trie);
  high  = trie[1].addr[127:32];
  // Address bits 63:32 number the routes, so no two of them can be the same route

  // Distinct sets: A and F in bank 0, B, G and B1 to B4 in bank 1
  set_a = $urandom_range(HostSets - 1);
  set_f = (set_a + 1 + $urandom_range(HostSets - 2)) % HostSets;
  set_b = $urandom_range(HostSets - 1);
  set_g = (set_b + 1) % HostSets;
  for (int i = 0; i < 4; i++) set_bi[i] = (set_b + 2 + i) % HostSets;
  scan_sets = {set_a, set_f, HostSets + set_b, HostSets + set_g};
  for (int i = 0; i < 4; i++) scan_sets.push_back(HostSets + set_bi[i]);

  // F and G full of routes whose sets are F and G
  for (int k = 0; k < 2 * LongWays; k++)
    fillers.push_back(long_route(
                      vrf,
                      FamilyV6,
                      128,
                      long_hash::addr_for_sets(
                          vrf, {high[95:32], 32'(1 + k)}, set_f, set_g
                      ),
                      long_random_fwd()
                      ));
  // Three routes in each Bi, whose other set F is full
  for (int i = 0; i < 4; i++)
    for (int k = 0; k < 3; k++)
      fillers.push_back(long_route(
                        vrf,
                        FamilyV6,
                        128,
                        long_hash::addr_for_sets(
                            vrf, {high[95:32], 32'(16 + 4 * i + k)}, set_f, set_bi[i]
                        ),
                        long_random_fwd()
                        ));
  // A filled by routes that could move to Bi, B by routes that cannot move
  for (int i = 0; i < 4; i++)
    movers.push_back(long_route(
                     vrf,
                     FamilyV6,
                     128,
                     long_hash::addr_for_sets(
                         vrf, {high[95:32], 32'(40 + i)}, set_a, set_bi[i]
                     ),
                     long_random_fwd()
                     ));
  for (int i = 0; i < 4; i++)
    blockers.push_back(long_route(
                       vrf,
                       FamilyV6,
                       128,
                       long_hash::addr_for_sets(
                           vrf, {high[95:32], 32'(48 + i)}, set_f, set_b
                       ),
                       long_random_fwd()
                       ));
  // Routes whose two sets are A and B
  for (int i = 0; i < 8; i++)
    newcomers.push_back(long_route(
                        vrf,
                        FamilyV6,
                        128,
                        long_hash::addr_for_sets(
                            vrf, {high[95:32], 32'(56 + i)}, set_a, set_b
                        ),
                        long_random_fwd()
                        ));
  foreach (newcomers[i])
    lk_check(long_hash::set_of(vrf, newcomers[i].addr, 0) == set_a && long_hash::set_of(
             vrf, newcomers[i].addr, 1) == set_b, "moves: address solver missed its sets");

  foreach (fillers[i]) long_queue(OpRouteAdd, fillers[i], 0, "fillers");
  foreach (movers[i]) long_queue(OpRouteAdd, movers[i], 0, "movers");
  foreach (blockers[i]) long_queue(OpRouteAdd, blockers[i], 0, "blockers");
  long_run("residents");
  long_scan("residents placed by the rule", scan_sets);
  long_pool = {fillers, movers, blockers};

  // Each newcomer must move one mover to its Bi. Nearly every lookup in the meantime is of a
  // route that may be moving, so a gap between the new copy and the old one is seen.
  long_pool = movers;
  long_feed_pool_pct = 95;
  long_feed(1'b1);
  for (int i = 0; i < 4; i++) begin
    long_queue(OpRouteAdd, newcomers[i], 0, "newcomer that needs a move");
    long_run("newcomer");
    repeat (200) @(posedge clk_i);
    long_scan($sformatf("after move %0d", i + 1), scan_sets);
  end
  long_feed(1'b0);
  long_pool = {fillers, movers, blockers};
  for (int i = 0; i < 4; i++) long_pool.push_back(newcomers[i]);
  long_feed_pool_pct = 85;
  for (int i = 0; i < 4; i++)
    lk_check(long_places.where.exists(long_name(movers[i])) && long_places.where[long_name(movers[i]
             )] >= 0 && long_places.where[long_name(movers[i])] / LongWays == HostSets + set_bi[i],
             $sformatf(
             "moves: mover %0d is not in its other set after four moves (at %s, other set %0d)",
             i,
             long_places.where_text(
                 long_name(movers[i])
             ),
             set_bi[i]
             ));
  // Where each route of A and B sits, for the log
  tb_info(
      $sformatf(
      "moves: sets A %0d and F %0d in bank 0, B %0d and G %0d in bank 1", set_a, set_f, set_b, set_g
      ));
  for (int i = 0; i < 4; i++) begin
    tb_info($sformatf(
            "moves: mover %0d at %s (other set %0d); newcomer %0d at %s; blocker %0d at %s",
            i,
            long_places.where_text(
                long_name(movers[i])
            ),
            set_bi[i],
            i,
            long_places.where_text(
                long_name(newcomers[i])
            ),
            i,
            long_places.where_text(
                long_name(blockers[i])
            )
            ));
  end

  // Nothing can move now: the next one goes to the ternary table and still reports host
  long_feed(1'b1);
  long_queue(OpRouteAdd, newcomers[4], 0, "overflow into the ternary table");
  long_run("overflow");
  long_pool.push_back(newcomers[4]);
  repeat (500) @(posedge clk_i);
  long_feed(1'b0);
  long_scan("after the overflow", scan_sets);
  lk_check(long_places.where.exists(long_name(newcomers[4])) && long_places.where[long_name(
           newcomers[4])] < 0 && long_places.where[long_name(newcomers[4])] != LongUnknown,
           $sformatf(
           "moves: the route that found no way is not in the ternary table (at %s)",
           long_places.where_text(
               long_name(newcomers[4])
           )
           ));

  // Fill the ternary table; then neither a /128 nor a /100 has space
  free = TernaryEntries - long_places.entry_owner.num();
  for (int k = 0; k < int'(free); k++) begin
    value = long_route(vrf, FamilyV6, 65 + $urandom_range(62), lk_random_addr(FamilyV6),
                       long_random_fwd());
    ternaries.push_back(value);
    long_queue(OpRouteAdd, value, 0, "ternary fill");
  end
  long_feed(1'b1);
  long_run("ternary fill");
  long_pool = {long_pool, ternaries};
  long_queue_cmd(OpRouteAdd, newcomers[5], long_bit(StNoSpace), "no space for a /128");
  long_queue_cmd(OpRouteAdd, long_route(
                 vrf, FamilyV6, 100, lk_random_addr(FamilyV6), tb_fwd(FwdNexthop, 3)), long_bit(
                 StNoSpace), "no space for a /100");
  long_run("no space");
  long_pool.push_back(newcomers[5]);

  // A way freed in A takes the next route of A and B directly, in the freed way
  long_queue(OpRouteDelete, ternaries[3]);
  long_queue(OpRouteDelete, newcomers[1]);
  long_run("ternary entry and a way in A freed");
  long_queue(OpRouteAdd, newcomers[6], 0, "placed in the freed way");
  long_run("way in A taken");
  repeat (200) @(posedge clk_i);
  long_scan("freed way and entry", scan_sets);

  // With A full again the next one takes the freed ternary entry
  long_queue(OpRouteAdd, newcomers[5], 0, "overflow into the freed entry");
  long_run("freed entry taken");
  repeat (200) @(posedge clk_i);
  long_scan("second overflow", scan_sets);
  lk_check(long_places.where.exists(long_name(newcomers[5])) && long_places.where[long_name(
           newcomers[5])] < 0 && long_places.where[long_name(newcomers[5])] != LongUnknown,
           "moves: the second route that found no way is not in the ternary table");
  long_queue(OpRouteDelete, newcomers[4]);
  long_run("overflowed route deleted");
  repeat (500) @(posedge clk_i);
  long_feed(1'b0);
  long_scan("end", scan_sets);
  long_check_all("moves end");
  lk_check(long_cmd_errors == 0, $sformatf("%0d commands gave an unexpected status", long_cmd_errors
           ));
  long_require(SrcHost, 500, "moves");
  long_finish("moves");
endtask

// ---------------------------------------------------------------------------
// Parity
// ---------------------------------------------------------------------------

// Routes of one VRF that share their two sets, so the first bank-0 set holds two of them
task automatic long_parity_setup(output long_route_t pair[$], output int unsigned set0,
                                 output int unsigned set1);
  long_route_t trie[$];
  int unsigned vrf;
  long_setup();
  vrf = 11 % VrfCount;
  long_vrfs = {vrf, 12 % VrfCount};
  trie = {
    long_route(vrf, FamilyV6, 0, '0, tb_fwd(FwdNexthop, 1)),
    long_route(long_vrfs[1], FamilyV6, 0, '0, tb_fwd(FwdNexthop, 2))
  };
  long_load_trie(trie);
  set0 = $urandom_range(HostSets - 1);
  set1 = $urandom_range(HostSets - 1);
  for (int k = 0; k < 4; k++) begin
    pair.push_back(long_route(
                   vrf,
                   FamilyV6,
                   128,
                   long_hash::addr_for_sets(
                       vrf, $urandom, set0, set1
                   ),
                   tb_fwd(
                       FwdNexthop, 3 + k)
                   ));
    long_queue(OpRouteAdd, pair[k], 0, "shared sets");
  end
  for (int k = 0; k < 40; k++) begin
    long_pool.push_back(long_route(vrf, FamilyV6, 128, lk_random_addr(FamilyV6), long_random_fwd()
                        ));
    long_queue(OpRouteAdd, long_pool[$], 0, "other hosts");
  end
  long_run("parity routes");
  long_pool = {long_pool, pair};
  long_scan_hosts("parity routes");
endtask

// Keys that read one set of one bank, in the routes' VRF and in another
task automatic long_send_set(input int unsigned bank, input int unsigned set, input int count,
                             input string label);
  bit [127:0] addr;
  int unsigned vrf;
  for (int k = 0; k < count; k++) begin
    vrf = long_vrfs[k%2];
    addr = (bank == 0) ? long_hash::addr_for_sets(vrf, {$urandom, $urandom, $urandom}, set,
                                                  $urandom_range(HostSets - 1)) :
        long_hash::addr_for_sets(vrf, {$urandom, $urandom, $urandom}, $urandom_range(HostSets - 1),
                                 set);
    void'(long_send(lk_key(vrf, FamilyV6, addr), label));
  end
endtask

// One way in each bank: a bad way traps every lookup that reads its set, a delete of its route
// fails with status parity, and a prune repairs it
task automatic test_long_parity_host();
  long_route_t pair     [$];
  int unsigned set0;
  int unsigned set1;
  int unsigned bank;
  int unsigned set;
  int          slot;
  int unsigned table_id;
  word_t       word;
  gbl_status_e status;
  long_route_t victim;
  long_route_t value;

  long_parity_setup(pair, set0, set1);
  for (int round = 0; round < 2; round++) begin
    // Rule: bank 0 way 0 and way 1 hold pair 0 and 2, bank 1 way 0 and way 1 hold pair 1 and 3
    victim = pair[2+round];
    if (!long_places.where.exists(long_name(victim))) begin
      lk_fail("parity: the route to be damaged was not found in the host table");
      break;
    end
    slot = long_places.where[long_name(victim)];
    bank = slot / LongWays / HostSets;
    set = (slot / LongWays) % HostSets;
    table_id = TblHost0 + bank * LongWays + slot % LongWays;
    lk_check(bank == round && set == ((round == 0) ? set0 : set1), $sformatf(
             "parity: route %0d is in bank %0d set %0d", 2 + round, bank, set));
    long_raw_read(table_id, set, word, status);
    lk_check(status == StOk && word == long_place::way_word(victim), $sformatf(
             "parity: table %0d row %0d read %048h status %02h, expected %048h",
             table_id,
             set,
             word,
             status,
             long_place::way_word(
                 victim
             )
             ));

    long_clear_perr();
    lk_queue_raw(table_id, set, long_place::way_word(victim), RawParityFlip);
    lk_run_cmds("bad host way");
    long_bad_set[bank*HostSets+set] = 1'b1;
    tb_info($sformatf("parity: bad parity in table %0d row %0d", table_id, set));

    long_reset_counts();
    long_feed(1'b1);
    long_send_set(bank, set, 60, "reads the bad set");
    long_send_set(1 - bank, set, 60, "same row, other bank");
    repeat (3000) @(posedge clk_i);
    long_feed(1'b0);
    lk_check(long_parity_traps >= 60 + 4, $sformatf(
             "parity: only %0d parity traps", long_parity_traps));
    long_check_perr(table_id, set, "bad host way");

    // A delete must read the bad way; a prune removes the route and repairs the set
    long_queue_cmd(OpRouteDelete, victim, long_bit(StParity), "delete of the bad way");
    // Parity ranks above exists, and range above parity
    long_queue_cmd(OpRouteAdd, victim, long_bit(StParity), "add of the route in the bad way");
    value = victim;
    value.fwd = tb_fwd(FwdNexthop, 33);
    long_queue_cmd(OpRouteModify, value, long_bit(StParity), "modify of the bad way");
    long_queue_high(OpRouteModify, value, FwdWidth + $urandom_range(63 - FwdWidth),
                    "modify of the bad way, forwarding bits 63:18");
    long_run("delete of the bad way");
    long_queue(OpRoutePrune, victim, 0, "prune of the bad way");
    long_run("prune");
    long_bad_set.delete();
    long_feed(1'b1);
    long_send_set(bank, set, 60, "set repaired");
    repeat (2000) @(posedge clk_i);
    long_queue(OpRouteAdd, victim, 0, "added again");
    long_run("added again");
    repeat (1000) @(posedge clk_i);
    long_feed(1'b0);
  end
  long_scan_hosts("parity end");
  long_finish("parity host");
endtask

task automatic test_long_parity_ternary();
  long_route_t trie     [$];
  long_route_t ternaries[$];
  long_route_t victim;
  int unsigned vrf;
  int          entry;
  word_t       word;
  gbl_status_e status;

  long_setup();
  vrf = 13 % VrfCount;
  long_vrfs = {vrf};
  trie = {long_route(vrf, FamilyV6, 0, '0, tb_fwd(FwdNexthop, 1))};
  long_load_trie(trie);
  for (int k = 0; k < 6; k++) begin
    ternaries.push_back(
        long_route(vrf, FamilyV6, 70 + 9 * k, lk_random_addr(FamilyV6), tb_fwd(FwdNexthop, 2 + k)));
    long_queue(OpRouteAdd, ternaries[k], 0, "ternary routes");
  end
  for (int k = 0; k < 20; k++) begin
    long_pool.push_back(long_route(vrf, FamilyV6, 128, lk_random_addr(FamilyV6), long_random_fwd()
                        ));
    long_queue(OpRouteAdd, long_pool[$], 0, "host routes");
  end
  long_run("routes");
  long_pool = {long_pool, ternaries};
  long_scan_hosts("ternary placed from entry 0");

  victim = ternaries[3];
  if (!long_places.where.exists(long_name(victim))) begin
    lk_fail("parity: the route to be damaged was not found in the ternary table");
    long_finish("parity ternary");
    return;
  end
  entry = -1 - long_places.where[long_name(victim)];
  lk_check(entry == 3, $sformatf("parity: /%0d route is in ternary entry %0d", victim.len, entry));
  long_raw_read(TblTernary, entry, word, status);
  lk_check(status == StOk && word == long_place::entry_word(victim), $sformatf(
           "parity: ternary entry %0d read %048h status %02h, expected %048h",
           entry,
           word,
           status,
           long_place::entry_word(
               victim
           )
           ));
  long_clear_perr();
  lk_queue_raw(TblTernary, entry, long_place::entry_word(victim), RawParityFlip);
  lk_run_cmds("bad ternary entry");
  long_bad_entry[entry] = victim;

  long_reset_counts();
  long_feed(1'b1);
  for (int k = 0; k < 60; k++)
    void'(long_send(
        lk_key(vrf, FamilyV6, lk_inside(FamilyV6, victim.len, victim.addr)), "matches the bad entry"
    ));
  repeat (3000) @(posedge clk_i);
  long_feed(1'b0);
  lk_check(long_parity_traps >= 60, $sformatf("parity: only %0d parity traps", long_parity_traps));
  long_check_perr(TblTernary, entry, "bad ternary entry");
  tb_info($sformatf(
          "parity: %0d lookups that do not match the bad entry trapped, %0d did not",
          long_loose_traps,
          long_by_source[0] + long_by_source[1] + long_by_source[2] + long_by_source[3]
          ));

  long_queue(OpRoutePrune, victim, 0, "prune of the bad entry");
  long_run("prune");
  long_bad_entry.delete();
  long_feed(1'b1);
  for (int k = 0; k < 60; k++)
    void'(long_send(
        lk_key(vrf, FamilyV6, lk_inside(FamilyV6, victim.len, victim.addr)), "entry repaired"
    ));
  repeat (2000) @(posedge clk_i);
  long_queue(OpRouteAdd, victim, 0, "added again");
  long_run("added again");
  repeat (1000) @(posedge clk_i);
  long_feed(1'b0);
  long_scan_hosts("ternary end");
  long_finish("parity ternary");
endtask

`GBL_TB_TEST(long_ranking)
`GBL_TB_TEST(long_status)
`GBL_TB_TEST(long_random)
`GBL_TB_TEST(long_capacity)
`GBL_TB_TEST(long_moves)
`GBL_TB_TEST(long_parity_host)
`GBL_TB_TEST(long_parity_ternary)
