// Route tables, trie images and the reference model for the trie walk testbench
`ifndef TB_TRIE_WALK_PKG_SVH
`define TB_TRIE_WALK_PKG_SVH

package tb_trie_walk_pkg;

  import gbl_pkg::*;
  import gbl_cfg_pkg::*;

  typedef bit [RowWidth-1:0] row_t;
  typedef bit [HalfWidth-1:0] half_t;
  typedef bit [FwdWidth-1:0] fwd_t;

  // Inline prefix part as the interface specification gives it: form bit 0,
  // bit 1 zero, count in bits 3:2, then entries of a position (top) and a
  // forwarding index from bit 4 up, the first entry lowest
  localparam int unsigned TbInlineHead = 4;
  localparam int unsigned TbInlinePos = Stride + 1;
  localparam int unsigned TbInlineEntry = TbInlinePos + FwdWidth;

  // Addresses are kept left-aligned in 128 bits for both families
  typedef bit [127:0] addr_t;

  typedef struct packed {
    bit [7:0]  level;
    bit [31:0] row;
    bit        leaf;
    bit        half;
  } loc_t;

  // ---------------------------------------------------------------------------
  // Family geometry and key bits
  // ---------------------------------------------------------------------------

  function automatic int unsigned family_levels(bit family);
    return family ? V6Levels : V4Levels;
  endfunction

  function automatic int unsigned family_pad(bit family);
    return family ? V6Pad : V4Pad;
  endfunction

  function automatic int unsigned family_width(bit family);
    return family ? V6AddrWidth : V4AddrWidth;
  endfunction

  function automatic addr_t prefix_mask(int unsigned len);
    addr_t ones;
    ones = '1;
    if (len == 0) return '0;
    return ~(ones >> len);
  endfunction

  // Destination field as the lookup port carries it. Bits the family does not
  // use are filled with noise, which the walk must ignore.
  function automatic addr_t to_dst(bit family, addr_t addr, addr_t noise);
    if (family) return addr;
    return {noise[127:32], addr[127:96]};
  endfunction

  function automatic bit key_bit(bit family, addr_t addr, int unsigned position);
    int unsigned pad;
    pad = family_pad(family);
    if (position < pad) return 1'b0;
    return addr[127-(position-pad)];
  endfunction

  function automatic int unsigned key_chunk(bit family, addr_t addr, int unsigned level);
    int unsigned value;
    value = 0;
    for (int unsigned idx = 0; idx < Stride; idx++) begin
      value = (value << 1) | 32'(key_bit(family, addr, level * Stride + idx));
    end
    return value;
  endfunction

  // Address bit that holds trie key bit position, for building test routes
  function automatic addr_t with_key_bit(bit family, addr_t addr, int unsigned position, bit value);
    int unsigned pad;
    addr_t result;
    pad = family_pad(family);
    result = addr;
    if (position >= pad) result[127-(position-pad)] = value;
    return result;
  endfunction

  function automatic addr_t random_addr();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic int unsigned table_key(int unsigned vrf, bit family);
    return (family ? VrfCount : 0) + vrf;
  endfunction

  function automatic longint unsigned row_key(int unsigned level, int unsigned row);
    return (longint'(level) << 32) | longint'(row);
  endfunction

  // ---------------------------------------------------------------------------
  // Routes, nodes and expected results
  // ---------------------------------------------------------------------------

  typedef class tw_node;

  class tw_route;
    int unsigned id;
    int unsigned vrf;
    bit          family;
    addr_t       addr;
    int unsigned len;
    int unsigned result_index;
    fwd_t        fwd;
    // A hidden route only makes the nodes on its path and matches nothing
    bit          hidden;
    tw_node      node;
  endclass

  class tw_node;
    int unsigned level;
    bit          family;
    tw_node      child[int unsigned];
    int unsigned internal_route[int unsigned];
    int unsigned full_route[int unsigned];
    bit          is_leaf;
    // Prefix part in the inline form, for a leaf or a full node
    bit          is_inline;
    int unsigned row;
    bit          half;
    int unsigned result_base;
    int unsigned child_base;
    bit          child_leaf;

    function new(int unsigned level, bit family);
      this.level  = level;
      this.family = family;
    endfunction

    function int unsigned entries();
      return internal_route.num() + full_route.num();
    endfunction

    function loc_t loc();
      loc_t where;
      where.level = 8'(level);
      where.row   = row;
      where.leaf  = is_leaf;
      where.half  = half;
      return where;
    endfunction
  endclass

  class tw_expect;
    bit          bad_vrf;
    bit          perr;
    bit          hit;
    int unsigned len;
    int unsigned ptr;
    bit          is_inline;
    bit          from_leaf;
    fwd_t        fwd;
    bit          family;
    int unsigned perr_level;
    int unsigned perr_row;
    int unsigned reads;
  endclass

  class tw_route_list;
    tw_route routes[$];
  endclass

  // ---------------------------------------------------------------------------
  // Image builder and reference
  // ---------------------------------------------------------------------------

  class tw_image;
    tw_route      routes                 [     $];
    tw_route_list tables[int unsigned];
    bit           seen[string];
    tw_node       roots[int unsigned];
    row_t         rows[longint unsigned];
    int unsigned  next_half              [Levels];
    int unsigned  next_result;
    int unsigned  leaf_arrays            [Levels];
    int unsigned  full_arrays            [Levels];
    int unsigned  shared_rows            [Levels];
    int unsigned  inline_percent;
    int unsigned  inline_leaves          [4];
    int unsigned  array_leaves;
    int unsigned  mixed_arrays;
    int unsigned  inline_nodes;

    function new();
      next_result    = 0;
      inline_percent = 0;
      array_leaves   = 0;
      mixed_arrays   = 0;
      inline_nodes   = 0;
      foreach (inline_leaves[count]) inline_leaves[count] = 0;
      for (int unsigned level = 0; level < Levels; level++) begin
        next_half[level]   = 0;
        leaf_arrays[level] = 0;
        full_arrays[level] = 0;
        shared_rows[level] = 0;
      end
    endfunction

    // Child arrays of every bank with a second tile row start the given rows
    // below it, so that arrays straddle the tile boundary and child counts
    // carry into the next bank's tile-row bits
    function void start_below_tile(int unsigned rows);
      for (int unsigned level = 1; level < Levels; level++) begin
        if (NodeRows[level] > SramTileDepth) next_half[level] = 2 * (SramTileDepth - rows);
      end
    endfunction

    // Adds a route once; returns 0 for a duplicate
    function bit add(int unsigned vrf, bit family, addr_t addr, int unsigned len,
                     bit hidden = 1'b0);
      tw_route route;
      string   name;
      if (len > family_width(family)) $fatal(1, "route length %0d too long", len);
      if (vrf >= VrfCount) $fatal(1, "route VRF %0d out of range", vrf);
      addr = addr & prefix_mask(len);
      name = $sformatf("%0d/%0d/%032h/%0d", vrf, family, addr, len);
      if (seen.exists(name)) return 1'b0;
      seen[name]         = 1'b1;
      route              = new();
      route.id           = routes.size();
      route.vrf          = vrf;
      route.family       = family;
      route.addr         = addr;
      route.len          = len;
      route.result_index = 0;
      // No route uses index 0, so an unused zero entry that matched would show
      route.fwd          = fwd_t'($urandom_range((1 << FwdWidth) - 1, 1));
      route.hidden       = hidden;
      routes.push_back(route);
      if (hidden) return 1'b1;
      if (!tables.exists(table_key(vrf, family))) tables[table_key(vrf, family)] = new();
      tables[table_key(vrf, family)].routes.push_back(route);
      return 1'b1;
    endfunction

    function void insert(tw_route route);
      int unsigned levels;
      int unsigned key_len;
      int unsigned level;
      int unsigned inner;
      int unsigned chunk;
      tw_node      node;
      levels  = family_levels(route.family);
      key_len = route.len + family_pad(route.family);
      level   = (key_len == levels * Stride) ? levels - 1 : key_len / Stride;
      if (!roots.exists(table_key(route.vrf, route.family))) begin
        roots[table_key(route.vrf, route.family)] = new(0, route.family);
      end
      node = roots[table_key(route.vrf, route.family)];
      for (int unsigned step = 0; step < level; step++) begin
        chunk = key_chunk(route.family, route.addr, step);
        if (!node.child.exists(chunk)) node.child[chunk] = new(step + 1, route.family);
        node = node.child[chunk];
      end
      chunk = key_chunk(route.family, route.addr, level);
      route.node = node;
      if (route.hidden) return;
      if (key_len == levels * Stride) begin
        node.full_route[chunk] = route.id;
      end else begin
        inner = key_len % Stride;
        node.internal_route[(1<<inner)-1+(chunk>>(Stride-inner))] = route.id;
      end
    endfunction

    // A result array starts on a word, which keeps bit 0 of an array-form
    // prefix part clear
    function void place_results(tw_node node);
      if (node.is_inline) begin
        node.result_base = 0;
        return;
      end
      if (next_result % 2 != 0) next_result++;
      node.result_base = next_result;
      foreach (node.internal_route[position]) begin
        routes[node.internal_route[position]].result_index = next_result;
        next_result++;
      end
      foreach (node.full_route[chunk]) begin
        routes[node.full_route[chunk]].result_index = next_result;
        next_result++;
      end
      if (next_result > (1 << ResultPtrWidth)) begin
        $fatal(1, "image needs %0d result entries, more than the pointer reaches", next_result);
      end
    endfunction

    function void place_children(tw_node node, ref tw_node queue[$]);
      int unsigned next_level;
      int unsigned base;
      int unsigned idx;
      bit          all_leaf;
      bit          want_inline[int unsigned];
      int unsigned inline_count;
      node.child_base = 0;
      node.child_leaf = 1'b0;
      if (node.child.num() == 0) return;
      next_level = node.level + 1;
      all_leaf   = 1'b1;
      // A child without children can be a leaf, unless its prefix part is in
      // the array form and it holds full-length prefixes, which only a full
      // node's child bitmap has room for
      foreach (node.child[chunk]) begin
        tw_node child;
        child = node.child[chunk];
        want_inline[chunk] = draw_inline(child);
        if (child.child.num() != 0 || (!want_inline[chunk] && child.full_route.num() != 0)) begin
          all_leaf = 1'b0;
        end
      end
      if (all_leaf) begin
        base = next_half[next_level];
        next_half[next_level] += node.child.num();
        leaf_arrays[next_level]++;
      end else begin
        if (next_half[next_level] % 2 != 0) next_half[next_level]++;
        base = next_half[next_level];
        next_half[next_level] += 2 * node.child.num();
        full_arrays[next_level]++;
      end
      if (next_half[next_level] > 2 * NodeRows[next_level] || base >= (1 << NodePtrWidth)) begin
        $fatal(1, "image overflows the level %0d bank (%0d half-rows)", next_level,
               next_half[next_level]);
      end
      node.child_base = base;
      node.child_leaf = all_leaf;
      idx = 0;
      inline_count = 0;
      foreach (node.child[chunk]) begin
        tw_node child;
        child = node.child[chunk];
        child.is_leaf = all_leaf;
        child.is_inline = want_inline[chunk];
        if (child.is_inline && all_leaf) begin
          inline_count++;
          inline_leaves[child.entries()]++;
        end else if (all_leaf) begin
          array_leaves++;
        end else if (child.is_inline) begin
          inline_nodes++;
        end
        if (all_leaf) begin
          child.row  = (base + idx) / 2;
          child.half = 1'((base + idx) % 2);
        end else begin
          child.row  = base / 2 + idx;
          child.half = 1'b0;
        end
        queue.push_back(child);
        idx++;
      end
      if (inline_count > 0 && inline_count < node.child.num()) mixed_arrays++;
    endfunction

    function bit draw_inline(tw_node node);
      return InlineLeaves && node.entries() <= InlineSlots && $urandom_range(99) < inline_percent;
    endfunction

    // Entries in ascending position, full-length prefixes after the others
    function bit [LeafWidth-1:0] inline_word(tw_node node);
      bit [LeafWidth-1:0] word;
      int unsigned        slot;
      word    = '0;
      word[0] = 1'b1;
      word[3:2] = 2'(node.entries());
      slot    = 0;
      foreach (node.internal_route[position]) begin
        word[TbInlineHead+slot*TbInlineEntry+:TbInlineEntry] = {
          TbInlinePos'(position), routes[node.internal_route[position]].fwd
        };
        slot++;
      end
      foreach (node.full_route[chunk]) begin
        word[TbInlineHead+slot*TbInlineEntry+:TbInlineEntry] = {
          TbInlinePos'(InternalBits + chunk), routes[node.full_route[chunk]].fwd
        };
        slot++;
      end
      return word;
    endfunction

    function void write_node(tw_node node);
      bit [ChildBits-1:0] child_bits;
      bit [InternalBits-1:0] internal_bits;
      longint unsigned key;
      child_bits    = '0;
      internal_bits = '0;
      foreach (node.internal_route[position]) internal_bits[position] = 1'b1;
      if (node.level == family_levels(node.family) - 1) begin
        foreach (node.full_route[chunk]) child_bits[chunk] = 1'b1;
      end else begin
        foreach (node.child[chunk]) child_bits[chunk] = 1'b1;
      end
      key = row_key(node.level, node.row);
      if (!rows.exists(key)) rows[key] = '0;
      if (node.is_leaf) begin
        bit [LeafWidth-1:0] leaf_word;
        half_t              half_word;
        if (node.is_inline) begin
          leaf_word = inline_word(node);
        end else begin
          leaf_word = {internal_bits, ResultPtrWidth'(node.result_base)};
        end
        half_word = {^leaf_word, leaf_word};
        if (rows[key] != '0) shared_rows[node.level]++;
        rows[key] |= row_t'(half_word) << (node.half * HalfWidth);
      end else begin
        // Child part above the prefix part, which is laid out as a leaf
        bit [LeafWidth-1:0] prefix_word;
        bit [NodeWidth-1:0] node_word;
        if (node.is_inline) begin
          prefix_word = inline_word(node);
          if (node.level == family_levels(node.family) - 1) child_bits = '0;
        end else begin
          prefix_word = {internal_bits, ResultPtrWidth'(node.result_base)};
        end
        node_word = {child_bits, NodePtrWidth'(node.child_base), node.child_leaf, prefix_word};
        rows[key] = {^node_word, node_word};
      end
    endfunction

    // Nodes are placed breadth first, so every child array is contiguous
    function void build();
      tw_node queue[$];
      foreach (routes[idx]) insert(routes[idx]);
      foreach (roots[key]) begin
        roots[key].row       = key;
        roots[key].is_leaf   = 1'b0;
        roots[key].is_inline = draw_inline(roots[key]);
        if (roots[key].is_inline) inline_nodes++;
        queue.push_back(roots[key]);
      end
      while (queue.size() > 0) begin
        tw_node node;
        node = queue.pop_front();
        place_results(node);
        place_children(node, queue);
        write_node(node);
      end
    endfunction

    function row_t read_row(int unsigned level, int unsigned row);
      if (rows.exists(row_key(level, row))) return rows[row_key(level, row)];
      return '0;
    endfunction

    function void write_row(int unsigned level, int unsigned row, row_t value);
      rows[row_key(level, row)] = value;
    endfunction

    function bit loc_parity_bad(loc_t where);
      row_t  word;
      half_t half_word;
      word = read_row(where.level, where.row);
      if (!where.leaf) return ^word;
      half_word = half_t'(word >> (where.half * HalfWidth));
      return ^half_word;
    endfunction

    // Brute-force longest match over the route list
    function void longest_match(int unsigned vrf, bit family, addr_t addr, output bit hit,
                                output int unsigned len, output tw_route best);
      hit  = 1'b0;
      len  = 0;
      best = null;
      if (!tables.exists(table_key(vrf, family))) return;
      foreach (tables[table_key(
          vrf, family
      )].routes[idx]) begin
        tw_route route;
        route = tables[table_key(vrf, family)].routes[idx];
        if (((addr ^ route.addr) & prefix_mask(route.len)) == '0 && (!hit || route.len > len)) begin
          hit  = 1'b1;
          len  = route.len;
          best = route;
        end
      end
    endfunction

    // Rows a lookup reads, following the builder's own nodes
    function void walk(int unsigned vrf, bit family, addr_t addr, ref loc_t path[$]);
      tw_node node;
      loc_t   root;
      path.delete();
      if (vrf >= VrfCount) return;
      if (!roots.exists(table_key(vrf, family))) begin
        root.level = 0;
        root.row   = table_key(vrf, family);
        root.leaf  = 1'b0;
        root.half  = 1'b0;
        path.push_back(root);
        return;
      end
      node = roots[table_key(vrf, family)];
      path.push_back(node.loc());
      while (!node.is_leaf && node.level + 1 < family_levels(
          family
      )) begin
        int unsigned chunk;
        chunk = key_chunk(family, addr, node.level);
        if (!node.child.exists(chunk)) break;
        node = node.child[chunk];
        path.push_back(node.loc());
      end
    endfunction

    function tw_expect expect_lookup(int unsigned vrf, bit family, addr_t addr);
      tw_expect result;
      loc_t     path   [$];
      tw_route  best;
      result = new();
      result.bad_vrf = vrf >= VrfCount;
      result.family = family;
      result.reads = 0;
      if (result.bad_vrf) return result;
      longest_match(vrf, family, addr, result.hit, result.len, best);
      if (result.hit) begin
        result.is_inline = best.node.is_inline;
        result.from_leaf = best.node.is_leaf;
        result.fwd       = best.fwd;
        result.ptr       = best.result_index;
      end
      walk(vrf, family, addr, path);
      result.reads = path.size();
      foreach (path[idx]) begin
        if (loc_parity_bad(path[idx])) begin
          result.perr       = 1'b1;
          result.perr_level = path[idx].level;
          result.perr_row   = path[idx].row;
          result.reads      = idx + 1;
          break;
        end
      end
      return result;
    endfunction

    // -------------------------------------------------------------------------
    // Route generators
    // -------------------------------------------------------------------------

    function int unsigned random_len(bit family);
      int unsigned width;
      int unsigned pick;
      width = family_width(family);
      pick  = $urandom_range(99);
      if (family == FamilyV4) begin
        if (pick < 30) return (24 <= width) ? 24 : width;
        if (pick < 40) return width;
        if (pick < 50) return (16 <= width) ? 16 : width / 2;
      end else begin
        if (pick < 25) return (48 <= width) ? 48 : width;
        if (pick < 40) return width;
        if (pick < 50) return (32 <= width) ? 32 : width / 2;
      end
      return $urandom_range(width, 1);
    endfunction

    // Clustered routes: each is an anchor address with a few bits changed
    // just above its length, as an internet table clusters under its
    // allocations. Fully random routes would need a node per route per level.
    function void add_random(int unsigned count, int unsigned vrfs, int unsigned v6_percent,
                             int unsigned anchors, int unsigned spread);
      addr_t anchor_addr[int unsigned];
      int unsigned added;
      int unsigned tries;
      for (int unsigned idx = 0; idx < vrfs * 2 * anchors; idx++) anchor_addr[idx] = random_addr();
      // Only VRF 0 has default routes, so other VRFs can miss
      void'(add(0, FamilyV4, '0, 0));
      void'(add(0, FamilyV6, '0, 0));
      added = 2;
      tries = 0;
      while (added < count) begin
        int unsigned vrf;
        bit          family;
        int unsigned len;
        int unsigned flips;
        addr_t       addr;
        vrf    = $urandom_range(vrfs - 1);
        family = ($urandom_range(99) < v6_percent) ? FamilyV6 : FamilyV4;
        len    = random_len(family);
        addr   = anchor_addr[(vrf*2+32'(family))*anchors+$urandom_range(anchors-1)];
        flips  = $urandom_range(spread);
        for (int unsigned flip = 0; flip < flips && len > 0; flip++) begin
          int unsigned low;
          low = (len > spread) ? len - spread : 0;
          addr[127-$urandom_range(len-1, low)] ^= 1'b1;
        end
        if (add(vrf, family, addr, len)) added++;
        tries++;
        if (tries > 50 * count + 1000) $fatal(1, "route generator stuck at %0d routes", added);
      end
    endfunction

    // Lookup address close to a route: its prefix and random bits below
    function addr_t near_route(tw_route route);
      return route.addr | (random_addr() & ~prefix_mask(route.len));
    endfunction

    function tw_route any_route();
      return routes[$urandom_range(routes.size()-1)];
    endfunction

    function int unsigned rows_used(int unsigned level);
      int unsigned count;
      count = 0;
      foreach (rows[key]) begin
        if (key >> 32 == longint'(level)) count++;
      end
      return count;
    endfunction
  endclass

endpackage

`endif
