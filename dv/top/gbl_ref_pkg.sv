// Transaction-level reference model of the lookup path
package gbl_ref_pkg;

  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  localparam int unsigned HashBytes = 40;
  localparam int unsigned HashBits = 8 * HashBytes;
  localparam int unsigned V4KeyBits = V4Levels * Stride;
  localparam int unsigned V6KeyBits = V6Levels * Stride;

  // Group levels
  localparam int unsigned LvlUnderlay = 0;
  localparam int unsigned LvlOverlay = 1;

  // ---------------------------------------------------------------------------
  // Address helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned ref_trie_max_len(input bit family);
    return (family == FamilyV6) ? V6AddrWidth : V4AddrWidth;
  endfunction

  function automatic int unsigned ref_max_len(input bit family);
    return (family == FamilyV6) ? 128 : 32;
  endfunction

  function automatic int unsigned ref_pad(input bit family);
    return (family == FamilyV6) ? V6Pad : V4Pad;
  endfunction

  function automatic int unsigned ref_key_bits_total(input bit family);
    return (family == FamilyV6) ? V6KeyBits : V4KeyBits;
  endfunction

  function automatic int unsigned ref_last_level(input bit family);
    return ((family == FamilyV6) ? V6Levels : V4Levels) - 1;
  endfunction

  // Address with every bit past the prefix cleared; IPv4 keeps bits 31:0 only
  function automatic bit [127:0] ref_prefix_mask(input bit family, input int unsigned len,
                                                 input bit [127:0] addr);
    bit [127:0] keep;
    if (family == FamilyV4) begin
      keep = (len == 0) ? '0 : ({96'b0, 32'hFFFF_FFFF} << (32 - len)) & {96'b0, 32'hFFFF_FFFF};
    end else begin
      keep = (len == 0) ? '0 : ~128'b0 << (128 - len);
    end
    return addr & keep;
  endfunction

  // Trie key bits, left-aligned: key bit i (pad bits first) is bit 127-i
  function automatic bit [127:0] ref_key_bits(input bit family, input bit [127:0] addr);
    bit [127:0] bits;
    bits = '0;
    if (family == FamilyV4) begin
      bits = {96'b0, addr[31:0]} << (96 - V4Pad);
    end else begin
      bits = addr >> V6Pad;
    end
    return bits;
  endfunction

  // Key-bit length of a prefix: its length plus the pad
  function automatic int unsigned ref_key_len(input bit family, input int unsigned len);
    return len + ref_pad(family);
  endfunction

  function automatic bit ref_key_prefix_equal(input bit [127:0] first, input bit [127:0] second,
                                              input int unsigned bits);
    bit [127:0] keep;
    keep = (bits == 0) ? '0 : ~128'b0 << (128 - bits);
    return ((first ^ second) & keep) == '0;
  endfunction

  // Stride bits of level l
  function automatic int unsigned ref_chunk(input bit [127:0] key_bits, input int unsigned level);
    bit [127:0] shifted;
    shifted = key_bits << (level * Stride);
    return int'(shifted >> (128 - Stride));
  endfunction

  // ---------------------------------------------------------------------------
  // Hashes
  // ---------------------------------------------------------------------------

  // The 40-byte string, byte 0 in the top bits
  function automatic bit [HashBits-1:0] ref_hash_string(input gbl_key_t key, input bit symmetric);
    bit [127:0] addr_a;
    bit [127:0] addr_b;
    bit [ 15:0] port_a;
    bit [ 15:0] port_b;
    bit [ 23:0] label;
    bit [127:0] swap_addr;
    bit [ 15:0] swap_port;

    addr_a = key.src_addr;
    addr_b = key.dst_addr;
    port_a = key.src_port;
    port_b = key.dst_port;
    label  = {4'b0, key.flow_label};
    if (key.family == FamilyV4) begin
      addr_a = {96'b0, addr_a[31:0]};
      addr_b = {96'b0, addr_b[31:0]};
      label  = '0;
    end

    if (symmetric && (addr_a > addr_b || (addr_a == addr_b && port_a > port_b))) begin
      swap_addr = addr_a;
      addr_a = addr_b;
      addr_b = swap_addr;
      swap_port = port_a;
      port_a = port_b;
      port_b = swap_port;
    end
    return {addr_a, addr_b, key.protocol, port_a, port_b, label};
  endfunction

  // zlib.crc32 with a start value: reflected, polynomial 0x04C11DB7
  function automatic bit [31:0] ref_crc32(input bit [HashBits-1:0] data, input bit [31:0] seed);
    bit [31:0] crc;
    bit [7:0] octet;
    bit feedback;
    crc = ~seed;
    for (int i = 0; i < HashBytes; i++) begin
      octet = data[HashBits-1-8*i-:8];
      for (int k = 0; k < 8; k++) begin
        feedback = crc[0] ^ octet[k];
        crc = crc >> 1;
        if (feedback) crc = crc ^ 32'hEDB8_8320;
      end
    end
    return ~crc;
  endfunction

  // binascii.crc_hqx: MSB first, polynomial 0x1021, no final inversion
  function automatic bit [15:0] ref_crc16(input bit [HashBits-1:0] data, input bit [15:0] seed);
    bit [15:0] crc;
    bit [7:0] octet;
    bit feedback;
    crc = seed;
    for (int i = 0; i < HashBytes; i++) begin
      octet = data[HashBits-1-8*i-:8];
      for (int k = 7; k >= 0; k--) begin
        feedback = crc[15] ^ octet[k];
        crc = crc << 1;
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic bit [15:0] ref_hash_pick(input bit [31:0] crc32, input bit [15:0] crc16,
                                              input bit [1:0] hash_sel);
    case (hash_sel)
      2'd0: return crc32[15:0];
      2'd1: return crc32[31:16];
      2'd2: return crc16;
      default: return crc32[15:0] ^ crc16;
    endcase
  endfunction

  function automatic bit [15:0] ref_bucket_offset(input bit [15:0] hash,
                                                  input int unsigned log2_size);
    return hash & 16'((32'd1 << log2_size) - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Quotas by cumulative rounding
  // ---------------------------------------------------------------------------

  // Bound k is round(size * cumulative weight / total), halves rounded up
  function automatic void ref_quotas(input int unsigned weight[$], input int unsigned size,
                                     output int unsigned quota[$]);
    longint unsigned total;
    longint unsigned cumulative;
    longint unsigned bound;
    longint unsigned previous;
    quota = {};
    total = 0;
    foreach (weight[i]) total += weight[i];
    cumulative = 0;
    previous   = 0;
    foreach (weight[i]) begin
      cumulative += weight[i];
      bound = (total == 0) ? 0 : (2 * longint'(size) * cumulative + total) / (2 * total);
      quota.push_back(int'(bound - previous));
      previous = bound;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Result comparison
  // ---------------------------------------------------------------------------

  // Bits of care that are set must match
  function automatic bit ref_result_match(input gbl_result_t actual, input gbl_result_t expected,
                                          input gbl_result_t care);
    return ((actual ^ expected) & care) == '0;
  endfunction

  function automatic string ref_result_str(input gbl_result_t result);
    return $sformatf(
        "id=%0d act=%0d rsn=%0d code=%0d src=%0d len=%0d bk=%0d nh=%0d port=%0d rw=%0h mtu=%0d",
        result.key_id,
        result.action,
        result.reason,
        result.code,
        result.match_src,
        result.match_len,
        result.backup,
        result.nexthop,
        result.hop.port,
        result.hop.rewrite_ptr,
        result.hop.mtu_class
    );
  endfunction


  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [VrfWidth-1:0] vrf;
    bit                family;
    int unsigned       len;
    bit [127:0]        addr;
    gbl_fwd_t          fwd;
  } gbl_ref_route_t;

  // One change of a route or a next hop, kept so that any earlier state can be looked at again
  typedef struct {
    int           version;
    bit           is_route;
    int           slot;
    bit [127:0]   addr;
    bit           had;
    gbl_fwd_t     fwd_before;
    int           index;
    bit           hop_had;
    gbl_nexthop_t hop_before;
    bit           live;
  } gbl_ref_change_t;

  class gbl_ref_model;

    // Routes per (VRF, family, length), keyed by the masked address
    gbl_fwd_t route_fwd[int][bit [127:0]];

    // Host and ternary routes (/65 to /128) take part only once that unit is built
    bit long_prefix_built;

    gbl_nexthop_t nexthop[int];
    gbl_seed_t seed[int];
    gbl_group_t und_group[int];
    gbl_group_t ovl_group[int];
    gbl_bucket_t und_bucket[int];
    gbl_bucket_t ovl_bucket[int];
    bit down[int];

    bit miss_trap;
    bit [CodeWidth-1:0] miss_code;

    // Words marked bad
    bit bad_seed[int];
    bit bad_und_group[int];
    bit bad_ovl_group[int];
    bit bad_und_bucket[int];
    bit bad_ovl_bucket[int];
    bit bad_nexthop_a[int];
    bit bad_nexthop_b[int];
    bit bad_node[string];
    bit bad_result[string];

    // Check fields the specification leaves open (code of a forward or a
    // hardware trap, match fields of a walk that was cut short)
    bit strict;

    // Care mask of the last prediction
    gbl_result_t last_care;

    // State versions. With the journal on, every route and next-hop change is
    // recorded under the current version, and predict_at looks at the state as
    // it was when that version was current.
    int version;
    bit journal_on;
    int view_version;
    gbl_ref_change_t journal[$];
    int route_changes[int][bit [127:0]][$];
    int hop_changes[int][$];

    function new();
      long_prefix_built = 1'b0;
      miss_trap = 1'b0;
      miss_code = '0;
      strict = 1'b0;
      version = 0;
      journal_on = 1'b0;
      view_version = -1;
    endfunction

    static function int route_slot(input bit [VrfWidth-1:0] vrf, input bit family,
                                   input int unsigned len);
      return (int'(vrf) * 2 + int'(family)) * 129 + int'(len);
    endfunction

    static function string route_name(input bit [VrfWidth-1:0] vrf, input bit family,
                                      input int unsigned len, input bit [127:0] addr);
      return $sformatf("%0d/%0d/%0d/%032h", vrf, family, len, ref_prefix_mask(family, len, addr));
    endfunction

    // Routes

    function void add_route(input bit [VrfWidth-1:0] vrf, input bit family, input int unsigned len,
                            input bit [127:0] addr, input gbl_fwd_t fwd);
      if (len > ref_max_len(family)) begin
        $error("model: prefix length %0d too long for family %0d", len, family);
        return;
      end
      note_route(route_slot(vrf, family, len), ref_prefix_mask(family, len, addr));
      route_fwd[route_slot(vrf, family, len)][ref_prefix_mask(family, len, addr)] = fwd;
    endfunction

    function void delete_route(input bit [VrfWidth-1:0] vrf, input bit family,
                               input int unsigned len, input bit [127:0] addr);
      int slot;
      slot = route_slot(vrf, family, len);
      note_route(slot, ref_prefix_mask(family, len, addr));
      if (route_fwd.exists(slot)) route_fwd[slot].delete(ref_prefix_mask(family, len, addr));
    endfunction

    function bit route_exists(input bit [VrfWidth-1:0] vrf, input bit family,
                              input int unsigned len, input bit [127:0] addr);
      int slot;
      slot = route_slot(vrf, family, len);
      if (!route_fwd.exists(slot)) return 1'b0;
      return route_fwd[slot].exists(ref_prefix_mask(family, len, addr));
    endfunction

    // Every stored route of one VRF and family, trie lengths only
    function void trie_routes(input bit [VrfWidth-1:0] vrf, input bit family,
                              ref gbl_ref_route_t routes[$]);
      gbl_ref_route_t route;
      gbl_fwd_t same_length[bit [127:0]];
      routes = {};
      for (int len = 0; len <= int'(ref_trie_max_len(family)); len++) begin
        if (!route_fwd.exists(route_slot(vrf, family, len))) continue;
        same_length = route_fwd[route_slot(vrf, family, len)];
        foreach (same_length[addr]) begin
          route.vrf = vrf;
          route.family = family;
          route.len = len;
          route.addr = addr;
          route.fwd = same_length[addr];
          routes.push_back(route);
        end
      end
    endfunction

    // VRF and family pairs that hold a trie route
    function void used_roots(ref int roots[$]);
      int slot;
      int root;
      bit seen [int];
      roots = {};
      foreach (route_fwd[slot_index]) begin
        slot = slot_index;
        root = slot / 129;
        if (route_fwd[slot].num() == 0) continue;
        if ((slot % 129) > int'(ref_trie_max_len(bit'(root % 2)))) continue;
        if (!seen.exists(root)) begin
          seen[root] = 1'b1;
          roots.push_back(root);
        end
      end
    endfunction

    // Journal

    // Later changes belong to a new version, which is returned
    function int begin_change();
      version++;
      return version;
    endfunction

    function void note_route(input int slot, input bit [127:0] masked);
      gbl_ref_change_t change;
      if (!journal_on) return;
      change = '{default: 0};
      change.version = version;
      change.is_route = 1'b1;
      change.slot = slot;
      change.addr = masked;
      change.had = route_fwd.exists(slot) && route_fwd[slot].exists(masked);
      if (change.had) change.fwd_before = route_fwd[slot][masked];
      change.live = 1'b1;
      route_changes[slot][masked].push_back(journal.size());
      journal.push_back(change);
    endfunction

    function void set_nexthop(input int unsigned index, input gbl_nexthop_t hop);
      gbl_ref_change_t change;
      if (journal_on) begin
        change = '{default: 0};
        change.version = version;
        change.index = int'(index);
        change.hop_had = nexthop.exists(index);
        if (change.hop_had) change.hop_before = nexthop[index];
        change.live = 1'b1;
        hop_changes[int'(index)].push_back(journal.size());
        journal.push_back(change);
      end
      nexthop[index] = hop;
    endfunction

    // Undo the changes of one version, for a command that failed where it was
    // expected to succeed; the version then equals the one before it. A later
    // change of the same route or next hop takes over the state before it.
    function void revert(input int which);
      gbl_ref_change_t change;
      int ids[$];
      int later;
      for (int i = journal.size() - 1; i >= 0; i--) begin
        if (journal[i].version < which) break;
        if (journal[i].version != which || !journal[i].live) continue;
        change = journal[i];
        journal[i].live = 1'b0;
        ids = change.is_route ? route_changes[change.slot][change.addr] : hop_changes[change.index];
        later = -1;
        foreach (ids[k]) begin
          if (later < 0 && ids[k] > i && journal[ids[k]].live) later = ids[k];
        end
        if (later >= 0) begin
          journal[later].had = change.had;
          journal[later].fwd_before = change.fwd_before;
          journal[later].hop_had = change.hop_had;
          journal[later].hop_before = change.hop_before;
        end else if (change.is_route) begin
          if (change.had) route_fwd[change.slot][change.addr] = change.fwd_before;
          else if (route_fwd.exists(change.slot)) route_fwd[change.slot].delete(change.addr);
        end else if (change.hop_had) begin
          nexthop[change.index] = change.hop_before;
        end else begin
          nexthop.delete(change.index);
        end
      end
    endfunction

    // Route of one slot and masked address as seen from view_version
    function bit route_at(input int slot, input bit [127:0] masked, output gbl_fwd_t fwd);
      gbl_ref_change_t change;
      int ids[$];
      fwd = '0;
      if (view_version >= 0 && route_changes.exists(
              slot
          ) && route_changes[slot].exists(
              masked
          )) begin
        ids = route_changes[slot][masked];
        foreach (ids[i]) begin
          change = journal[ids[i]];
          if (change.live && change.version > view_version) begin
            fwd = change.fwd_before;
            return change.had;
          end
        end
      end
      if (!route_fwd.exists(slot) || !route_fwd[slot].exists(masked)) return 1'b0;
      fwd = route_fwd[slot][masked];
      return 1'b1;
    endfunction

    // Expected result with the state of an earlier version
    function gbl_result_t predict_at(input gbl_key_t key, input bit [PortCount-1:0] live,
                                     input int at_version);
      gbl_result_t result;
      view_version = (at_version >= version) ? -1 : at_version;
      result = predict(key, live);
      view_version = -1;
      return result;
    endfunction

    // Every trie route of a VRF and family at or below a prefix leaves
    function int prune_routes(input bit [VrfWidth-1:0] vrf, input bit family,
                              input int unsigned len, input bit [127:0] addr);
      bit [127:0] prefix;
      bit [127:0] doomed[$];
      gbl_fwd_t same_length[bit [127:0]];
      int slot;
      int count;
      prefix = ref_prefix_mask(family, len, addr);
      count  = 0;
      for (int sub = int'(len); sub <= int'(ref_trie_max_len(family)); sub++) begin
        slot = route_slot(vrf, family, sub);
        if (!route_fwd.exists(slot)) continue;
        doomed = {};
        same_length = route_fwd[slot];
        foreach (same_length[masked]) begin
          if (ref_prefix_mask(family, len, masked) == prefix) doomed.push_back(masked);
        end
        foreach (doomed[i]) begin
          note_route(slot, doomed[i]);
          route_fwd[slot].delete(doomed[i]);
          count++;
        end
      end
      return count;
    endfunction

    // Longest match: host, then ternary, then trie
    function bit longest_match(input bit [VrfWidth-1:0] vrf, input bit family,
                               input bit [127:0] addr, output gbl_ref_route_t route,
                               output gbl_match_src_e source);
      int slot;
      bit [127:0] masked;
      int top;
      route.vrf = vrf;
      route.family = family;
      route.len = 0;
      route.addr = '0;
      route.fwd = '0;
      source = SrcNone;

      if (long_prefix_built && family == FamilyV6) begin
        for (int len = 128; len > int'(ref_trie_max_len(family)); len--) begin
          slot   = route_slot(vrf, family, len);
          masked = ref_prefix_mask(family, len, addr);
          if (route_at(slot, masked, route.fwd)) begin
            route.len = len;
            route.addr = masked;
            source = (len == 128) ? SrcHost : SrcTernary;
            return 1'b1;
          end
        end
      end

      top = int'(ref_trie_max_len(family));
      for (int len = top; len >= 0; len--) begin
        slot   = route_slot(vrf, family, len);
        masked = ref_prefix_mask(family, len, addr);
        if (route_at(slot, masked, route.fwd)) begin
          route.len = len;
          route.addr = masked;
          source = SrcTrie;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Trie nodes and parity marks

    static function string node_name(input bit [VrfWidth-1:0] vrf, input bit family,
                                     input int unsigned level, input bit [127:0] addr);
      bit [127:0] path;
      bit [127:0] bits;
      bits = ref_key_bits(family, addr);
      path = (level == 0) ? '0 : bits & (~128'b0 << (128 - level * Stride));
      return $sformatf("%0d/%0d/%0d/%032h", vrf, family, level, path);
    endfunction

    // A walk reaches level l when some route's key bits run past the level's
    // first bit on the key's path
    function bit walk_reaches(input bit [VrfWidth-1:0] vrf, input bit family,
                              input int unsigned level, input bit [127:0] addr);
      bit [127:0] key;
      gbl_fwd_t same_length[bit [127:0]];
      if (level == 0) return 1'b1;
      key = ref_key_bits(family, addr);
      for (int len = 0; len <= int'(ref_trie_max_len(family)); len++) begin
        if (ref_key_len(family, len) < level * Stride) continue;
        if (!route_fwd.exists(route_slot(vrf, family, len))) continue;
        same_length = route_fwd[route_slot(vrf, family, len)];
        foreach (same_length[prefix]) begin
          if (ref_key_prefix_equal(ref_key_bits(family, prefix), key, level * Stride)) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void mark_bad_node(input bit [VrfWidth-1:0] vrf, input bit family,
                                input int unsigned level, input bit [127:0] addr);
      bad_node[node_name(vrf, family, level, addr)] = 1'b1;
    endfunction

    // A prune detached the damaged nodes
    function void clear_bad_nodes();
      bad_node.delete();
    endfunction

    // The result word of this route holds bad parity
    function void mark_bad_result(input bit [VrfWidth-1:0] vrf, input bit family,
                                  input int unsigned len, input bit [127:0] addr);
      bad_result[route_name(vrf, family, len, addr)] = 1'b1;
    endfunction

    function bit trie_parity_hit(input bit [VrfWidth-1:0] vrf, input bit family,
                                 input bit [127:0] addr);
      if (bad_node.num() == 0) return 1'b0;
      for (int level = 0; level <= int'(ref_last_level(family)); level++) begin
        if (!bad_node.exists(node_name(vrf, family, level, addr))) continue;
        if (walk_reaches(vrf, family, level, addr)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Table reads

    function gbl_group_t group_at(input int unsigned level, input int unsigned index);
      if (level == LvlOverlay) return ovl_group.exists(index) ? ovl_group[index] : '0;
      return und_group.exists(index) ? und_group[index] : '0;
    endfunction

    function gbl_bucket_t bucket_at(input int unsigned level, input int unsigned index);
      if (level == LvlOverlay) return ovl_bucket.exists(index) ? ovl_bucket[index] : '0;
      return und_bucket.exists(index) ? und_bucket[index] : '0;
    endfunction

    function gbl_nexthop_t nexthop_at(input int unsigned index);
      gbl_ref_change_t change;
      int ids[$];
      if (view_version >= 0 && hop_changes.exists(int'(index))) begin
        ids = hop_changes[int'(index)];
        foreach (ids[i]) begin
          change = journal[ids[i]];
          if (change.live && change.version > view_version)
            return change.hop_had ? change.hop_before : '0;
        end
      end
      return nexthop.exists(index) ? nexthop[index] : '0;
    endfunction

    function gbl_seed_t seed_at(input int unsigned vrf);
      return seed.exists(vrf) ? seed[vrf] : '0;
    endfunction

    function bit port_up(input bit [PortCount-1:0] live, input bit [PortIdWidth-1:0] port);
      if (int'(port) >= PortCount) return 1'b0;
      return live[port];
    endfunction

    // Hashes of a key with its VRF's seed
    function void key_hash(input gbl_key_t key, output bit [31:0] crc32, output bit [15:0] crc16);
      gbl_seed_t vrf_seed;
      bit [HashBits-1:0] data;
      vrf_seed = seed_at(int'(key.vrf));
      data = ref_hash_string(key, vrf_seed.symmetric);
      crc32 = ref_crc32(data, vrf_seed.crc32_seed);
      crc16 = ref_crc16(data, vrf_seed.crc16_seed);
    endfunction

    // Group stage: group entry, then bucket; returns the reason or RsnNone
    function gbl_reason_e group_stage(input int unsigned level, input int unsigned index,
                                      input bit [31:0] crc32, input bit [15:0] crc16,
                                      output gbl_bucket_t bucket, output int unsigned bucket_index);
      gbl_group_t group;
      int unsigned groups;
      int unsigned buckets;
      bit bad_group;
      bit bad_bucket;
      bucket = '0;
      bucket_index = 0;
      groups = (level == LvlOverlay) ? OverlayGroups : UnderlayGroups;
      buckets = (level == LvlOverlay) ? OverlayBuckets : UnderlayBuckets;
      if (index >= groups) return RsnBadIndex;

      group = group_at(level, index);
      bad_group = (level == LvlOverlay) ? bad_ovl_group.exists(index) : bad_und_group.exists(index);
      if (bad_group) return RsnParity;
      if (!group.valid || group.log2_size < GroupLog2Min || group.log2_size > GroupLog2Max) begin
        return RsnGroupInval;
      end

      bucket_index = int'(group.bucket_base) +
          int'(ref_bucket_offset(ref_hash_pick(crc32, crc16, group.hash_sel), group.log2_size));
      if (bucket_index >= buckets) return RsnBadIndex;
      bad_bucket = (level == LvlOverlay) ? bad_ovl_bucket.exists(bucket_index) :
          bad_und_bucket.exists(bucket_index);
      if (bad_bucket) return RsnParity;
      bucket = bucket_at(level, bucket_index);
      if (!bucket.primary.valid) return RsnNoMember;
      return RsnNone;
    endfunction

    // Expected result of a key with the given liveness at its first offer
    function gbl_result_t predict(input gbl_key_t key, input bit [PortCount-1:0] live);
      gbl_result_t result;
      gbl_result_t care;
      gbl_ref_route_t route;
      gbl_match_src_e source;
      gbl_reason_e reason;
      gbl_bucket_t bucket;
      int unsigned bucket_index;
      int unsigned underlay;
      int unsigned primary;
      int unsigned backup;
      bit backup_valid;
      bit hit;
      bit [31:0] crc32;
      bit [15:0] crc16;
      gbl_nexthop_t hop;

      result = '0;
      result.key_id = key.key_id;
      care = '1;

      // Bad VRF and seed parity come before the walk
      if (int'(key.vrf) >= VrfCount) begin
        result = trap(result, RsnBadVrf);
        last_care = relax_walk(relax_code(care));
        return result;
      end
      if (bad_seed.exists(int'(key.vrf))) begin
        result = trap(result, RsnParity);
        last_care = relax_walk(relax_code(care));
        return result;
      end

      // Longest match
      hit = longest_match(key.vrf, key.family, key.dst_addr, route, source);
      if (trie_parity_hit(key.vrf, key.family, key.dst_addr)) begin
        result = trap(result, RsnParity);
        last_care = relax_walk(relax_code(care));
        return result;
      end
      if (hit) begin
        result.match_src = source;
        result.match_len = LenWidth'(route.len);
      end
      if (hit && bad_result.exists(route_name(key.vrf, key.family, route.len, route.addr))) begin
        result = trap(result, RsnParity);
        last_care = relax_code(care);
        return result;
      end

      // Miss
      if (!hit) begin
        result.action = miss_trap ? ActTrap : ActDrop;
        result.reason = RsnNoRoute;
        result.code   = miss_code;
        if (!strict) care.match_len = '0;
        last_care = care;
        return result;
      end

      key_hash(key, crc32, crc16);

      case (route.fwd.type_sel)
        FwdSpecial: begin
          result.action = route.fwd.index[SpecialTrapBit] ? ActTrap : ActDrop;
          result.reason = RsnRoute;
          result.code = route.fwd.index[CodeWidth-1:0];
          last_care = care;
          return result;
        end

        FwdNexthop: begin
          if (int'(route.fwd.index) >= NexthopCount) begin
            result = trap(result, RsnBadIndex);
          end else if (bad_nexthop_a.exists(int'(route.fwd.index))) begin
            result = trap(result, RsnParity);
          end else begin
            result.nexthop = route.fwd.index;
            result.hop = nexthop_at(int'(route.fwd.index));
          end
          last_care = relax_code(care);
          return result;
        end

        default: begin
        end
      endcase

      // Overlay stage names the underlay group
      if (route.fwd.type_sel == FwdOverlay) begin
        reason = group_stage(LvlOverlay, int'(route.fwd.index), crc32, crc16, bucket, bucket_index);
        if (reason != RsnNone) begin
          result = trap(result, reason);
          last_care = relax_code(care);
          return result;
        end
        underlay = int'(bucket.primary.target);
        if (bucket.backup.valid && down.exists(underlay) && down[underlay]) begin
          underlay = int'(bucket.backup.target);
          // Whether this counts as the backup member is left open
          if (!strict) care.backup = 1'b0;
        end
      end else begin
        underlay = int'(route.fwd.index);
      end

      // Underlay stage names the next hops
      reason = group_stage(LvlUnderlay, underlay, crc32, crc16, bucket, bucket_index);
      if (reason == RsnNone) begin
        primary = int'(bucket.primary.target);
        backup = int'(bucket.backup.target);
        backup_valid = bucket.backup.valid;
        if (primary >= NexthopCount || (backup_valid && backup >= NexthopCount)) begin
          reason = RsnBadIndex;
        end else if (bad_nexthop_a.exists(
                primary
            ) || (backup_valid && bad_nexthop_b.exists(
                backup
            ))) begin
          reason = RsnParity;
        end
      end
      if (reason != RsnNone) begin
        result = trap(result, reason);
        last_care = relax_code(care);
        return result;
      end

      // Liveness choice
      hop = nexthop_at(primary);
      if (port_up(live, hop.port)) begin
        result.nexthop = NexthopIdWidth'(primary);
        result.hop = hop;
      end else if (backup_valid && port_up(live, nexthop_at(backup).port)) begin
        result.nexthop = NexthopIdWidth'(backup);
        result.hop = nexthop_at(backup);
        result.backup = 1'b1;
      end else begin
        result = trap(result, RsnNoMember);
      end
      last_care = relax_code(care);
      return result;
    endfunction

    static function gbl_result_t trap(input gbl_result_t result, input gbl_reason_e reason);
      gbl_result_t trapped;
      trapped = result;
      trapped.action = ActTrap;
      trapped.reason = reason;
      trapped.code = '0;
      trapped.backup = 1'b0;
      trapped.nexthop = '0;
      trapped.hop = '0;
      return trapped;
    endfunction

    function gbl_result_t relax_code(input gbl_result_t care);
      gbl_result_t relaxed;
      relaxed = care;
      if (!strict) relaxed.code = '0;
      return relaxed;
    endfunction

    function gbl_result_t relax_walk(input gbl_result_t care);
      gbl_result_t relaxed;
      relaxed = care;
      if (!strict) begin
        relaxed.match_src = gbl_match_src_e'(2'b00);
        relaxed.match_len = '0;
      end
      return relaxed;
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  class gbl_ref_stim;

    static function bit [127:0] random_addr(input bit family);
      bit [127:0] addr;
      addr = {$urandom, $urandom, $urandom, $urandom};
      if (family == FamilyV4) addr[127:32] = '0;
      return addr;
    endfunction

    // Address inside a prefix, random below it
    static function bit [127:0] within_prefix(input bit family, input int unsigned len,
                                              input bit [127:0] prefix);
      bit [127:0] host;
      host = random_addr(family) & ~ref_prefix_mask(family, len, ~128'b0);
      return ref_prefix_mask(family, len, prefix) | host;
    endfunction

    // Address that agrees with a prefix up to bit len-1 and differs at bit len
    static function bit [127:0] diverge(input bit family, input int unsigned len,
                                        input bit [127:0] prefix);
      bit [127:0] addr;
      int unsigned width;
      width = (family == FamilyV6) ? 128 : 32;
      addr  = prefix;
      if (len < width) addr[width-1-len] = ~addr[width-1-len];
      return addr;
    endfunction

    // Random flow fields around a destination; an IPv4 key gets random bits
    // above its address now and then, which every stage must ignore
    static function gbl_key_t key(input int unsigned vrf, input bit family, input bit [127:0] dst,
                                  input bit [KeyIdWidth-1:0] key_id);
      gbl_key_t value;
      value.key_id = key_id;
      value.vrf = VrfWidth'(vrf);
      value.family = family;
      value.src_addr = {$urandom, $urandom, $urandom, $urandom};
      value.dst_addr = dst;
      value.protocol = 8'($urandom);
      value.src_port = 16'($urandom);
      value.dst_port = 16'($urandom);
      value.flow_label = 20'($urandom);
      value.ingress_port = 8'($urandom);
      if (family == FamilyV4 && $urandom_range(3) == 0)
        value.dst_addr[127:32] = {$urandom, $urandom, $urandom};
      return value;
    endfunction

    static function gbl_nexthop_t hop(input int unsigned port, input int unsigned rewrite,
                                      input int unsigned mtu);
      gbl_nexthop_t value;
      value.port = PortIdWidth'(port);
      value.rewrite_ptr = RewriteWidth'(rewrite);
      value.mtu_class = MtuClassWidth'(mtu);
      return value;
    endfunction

    static function gbl_group_t group(input int unsigned log2_size, input int unsigned bucket_base,
                                      input int unsigned hash_sel, input bit valid);
      gbl_group_t value;
      value = '0;
      value.valid = valid;
      value.resilient = 1'b1;
      value.hash_sel = gbl_hash_sel_e'(hash_sel);
      value.log2_size = Log2SizeWidth'(log2_size);
      value.bucket_base = BucketPtrWidth'(bucket_base);
      value.member_base = BucketPtrWidth'(bucket_base);
      return value;
    endfunction

    // A backup below zero leaves the backup reference invalid
    static function gbl_bucket_t bucket(input int unsigned primary, input int backup,
                                        input int unsigned primary_slot,
                                        input int unsigned backup_slot);
      gbl_bucket_t value;
      value = '0;
      value.primary.valid = 1'b1;
      value.primary.slot = MemberIdxWidth'(primary_slot);
      value.primary.target = 16'(primary);
      if (backup >= 0) begin
        value.backup.valid  = 1'b1;
        value.backup.slot   = MemberIdxWidth'(backup_slot);
        value.backup.target = 16'(backup);
      end
      return value;
    endfunction

    static function gbl_seed_t seed(input bit symmetric, input bit [15:0] crc16_seed,
                                    input bit [31:0] crc32_seed);
      gbl_seed_t value;
      value.symmetric  = symmetric;
      value.crc16_seed = crc16_seed;
      value.crc32_seed = crc32_seed;
      return value;
    endfunction

    // Next hops 1 to 64 on assorted ports, underlay groups 1 to 8 of 16 to 64
    // buckets over them, and overlay groups 1 and 2 over the underlay groups
    static function void standard_groups(input gbl_ref_model model);
      int unsigned base;
      int unsigned size;
      int backup;
      for (int n = 1; n <= 64; n++)
      model.nexthop[n] = hop((n * 5) % PortCount, 20'h10000 + n, n % 16);
      // Bases are not multiples of the group size, so the offset must be added
      base = 3;
      for (int g = 1; g <= 8; g++) begin
        size = 4 + (g % 3);
        model.und_group[g] = group(size, base, g % 4, 1'b1);
        for (int b = 0; b < (1 << size); b++) begin
          backup = ($urandom_range(5) == 0) ? -1 : 1 + int'($urandom_range(63));
          model.und_bucket[base+b] =
              bucket(1 + $urandom_range(63), backup, $urandom_range(7), $urandom_range(7));
        end
        base += (1 << size) + 5;
      end
      base = 7;
      for (int g = 1; g <= 2; g++) begin
        model.ovl_group[g] = group(4 + g, base, (g + 1) % 4, 1'b1);
        for (int b = 0; b < (1 << (4 + g)); b++) begin
          model.ovl_bucket[base+b] =
              bucket(1 + $urandom_range(7), 1 + int'($urandom_range(7)), 0, 1);
        end
        base += (1 << (4 + g)) + 9;
      end
    endfunction

    // Underlay groups 1 to 4, one per hash select, sharing buckets from 0 on;
    // bucket b names next hop b, so a result's next hop is its bucket offset
    static function void hash_groups(input gbl_ref_model model, input int unsigned log2_size);
      for (int sel = 0; sel < 4; sel++) model.und_group[1+sel] = group(log2_size, 0, sel, 1'b1);
      for (int b = 0; b < (1 << log2_size); b++) model.und_bucket[b] = bucket(b, -1, 0, 0);
    endfunction

  endclass

endpackage
