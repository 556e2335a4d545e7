// Table images built from the reference model, loaded by raw writes
package gbl_image_pkg;

  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_ref_pkg::*;

  typedef struct {
    bit [TableIdWidth-1:0] table_id;
    int unsigned           row;
    bit [MntDataWidth-1:0] word;
    bit [1:0]              parity_mode;
  } gbl_image_write_t;

  typedef struct {
    bit          found;
    bit          leaf;
    int unsigned table_id;
    int unsigned row;
    int unsigned half;
  } gbl_image_node_loc_t;

  typedef struct {
    bit [127:0]  key_bits;
    int unsigned key_len;
    gbl_fwd_t    fwd;
    string       name;
  } gbl_image_route_t;

  // ---------------------------------------------------------------------------
  // Word formats, parity bit on top
  // ---------------------------------------------------------------------------

  function automatic bit [MntDataWidth-1:0] img_with_parity(input bit [MntDataWidth-1:0] payload,
                                                            input int unsigned width);
    bit [MntDataWidth-1:0] word;
    bit [MntDataWidth-1:0] keep;
    keep = (MntDataWidth'(1) << (width - 1)) - 1;
    word = payload & keep;
    word[width-1] = ^word;
    return word;
  endfunction

  function automatic bit [MntDataWidth-1:0] img_seed_word(input gbl_seed_t seed);
    return img_with_parity(MntDataWidth'(seed), $bits(gbl_seed_t) + 1);
  endfunction

  function automatic bit [MntDataWidth-1:0] img_group_word(input gbl_group_t group);
    return img_with_parity(MntDataWidth'(group), $bits(gbl_group_t) + 1);
  endfunction

  function automatic bit [MntDataWidth-1:0] img_bucket_word(input gbl_bucket_t bucket);
    return img_with_parity(MntDataWidth'(bucket), $bits(gbl_bucket_t) + 1);
  endfunction

  function automatic bit [MntDataWidth-1:0] img_nexthop_word(input gbl_nexthop_t hop);
    return img_with_parity(MntDataWidth'(hop), $bits(gbl_nexthop_t) + 1);
  endfunction

  function automatic bit [MntDataWidth-1:0] img_node_word(input gbl_node_t node);
    return img_with_parity(MntDataWidth'(node), RowWidth);
  endfunction

  function automatic bit [MntDataWidth-1:0] img_result_word(input gbl_result_entry_t low,
                                                            input gbl_result_entry_t high);
    return img_with_parity(MntDataWidth'({high, low}), ResultWordWidth);
  endfunction

  // One half of a leaf row, placed into the row with its own parity bit
  function automatic bit [MntDataWidth-1:0] img_put_leaf(
      input bit [MntDataWidth-1:0] row, input int unsigned half, input gbl_leaf_t leaf);
    bit [MntDataWidth-1:0] word;
    bit [HalfWidth-1:0] half_word;
    word = row;
    half_word = {^leaf, leaf};
    word[half*HalfWidth+:HalfWidth] = half_word;
    return word;
  endfunction

  // A full node holds a leaf-shaped prefix part in its low bits when its
  // internal bitmap and result base sit there in the leaf's order
  function automatic bit img_prefix_part_low();
    gbl_node_t node;
    gbl_leaf_t leaf;
    node = '0;
    node.internal_bitmap = '1;
    leaf = '0;
    leaf.internal_bitmap = '1;
    return MntDataWidth'(node) == MntDataWidth'(leaf);
  endfunction

  // Inline prefix part: entries in ascending position, unused ones zero
  function automatic gbl_leaf_t img_inline_leaf(input int unsigned positions[$],
                                                input gbl_fwd_t fwds[$]);
    gbl_leaf_inline_t value;
    value = '0;
    value.is_inline = 1'b1;
    value.count = 2'(positions.size());
    foreach (positions[i]) begin
      value.entry[i].pos = InlinePosWidth'(positions[i]);
      value.entry[i].fwd = fwds[i];
    end
    return gbl_leaf_t'(LeafWidth'(value));
  endfunction

  // ---------------------------------------------------------------------------
  // Builder
  // ---------------------------------------------------------------------------

  class gbl_image;

    gbl_ref_model model;
    gbl_image_write_t writes[$];

    // Write full nodes and other words with their parity as built (mode 2)
    // instead of letting the block compute it (mode 0)
    bit verbatim_all;

    // Prefix parts in the inline form where their prefixes fit, each with a
    // chance of inline_pct percent (root entries of inline_root_pct); a leaf
    // that holds a full-length prefix is always inline
    bit inline_parts;
    int unsigned inline_pct;
    int unsigned inline_root_pct;
    int unsigned inline_leaves;
    int unsigned inline_nodes;

    // Result entries below this one are left unused
    int unsigned result_floor;

    // Bump allocators: half rows per bank, entries in the result memory
    int unsigned next_half[Levels];
    int unsigned next_entry;

    bit [MntDataWidth-1:0] node_row[int][int];
    bit row_leaf[int][int];
    gbl_result_entry_t entry[int];
    string entry_owner[int];
    int unsigned route_entry[string];
    gbl_image_node_loc_t node_loc[string];

    int unsigned full_nodes;
    int unsigned leaf_nodes;
    int unsigned overflow;

    function new(input gbl_ref_model model);
      this.model = model;
      verbatim_all = 1'b0;
      inline_parts = 1'b0;
      inline_pct = 100;
      inline_root_pct = 0;
      result_floor = 0;
      clear();
    endfunction

    function void clear();
      writes = {};
      foreach (next_half[bank]) next_half[bank] = 0;
      next_entry = result_floor;
      node_row.delete();
      row_leaf.delete();
      entry.delete();
      entry_owner.delete();
      route_entry.delete();
      node_loc.delete();
      full_nodes = 0;
      leaf_nodes = 0;
      overflow = 0;
      inline_leaves = 0;
      inline_nodes = 0;
    endfunction

    static function string loc_name(input bit [VrfWidth-1:0] vrf, input bit family,
                                    input int unsigned level, input bit [127:0] key_bits);
      bit [127:0] path;
      path = (level == 0) ? '0 : key_bits & (~128'b0 << (128 - level * Stride));
      return $sformatf("%0d/%0d/%0d/%032h", vrf, family, level, path);
    endfunction

    // Node on the path of an address, as a lookup would read it
    function gbl_image_node_loc_t find_node(input bit [VrfWidth-1:0] vrf, input bit family,
                                            input int unsigned level, input bit [127:0] addr);
      gbl_image_node_loc_t loc;
      string name;
      loc  = '{default: 0};
      name = loc_name(vrf, family, level, ref_key_bits(family, addr));
      if (node_loc.exists(name)) loc = node_loc[name];
      return loc;
    endfunction

    // Result entry of a route, -1 when the route is not in the image
    function int find_entry(input bit [VrfWidth-1:0] vrf, input bit family, input int unsigned len,
                            input bit [127:0] addr);
      string name;
      name = gbl_ref_model::route_name(vrf, family, len, addr);
      return route_entry.exists(name) ? int'(route_entry[name]) : -1;
    endfunction

    // Routes whose entries share a result word
    function void word_routes(input int unsigned word_index, ref string names[$]);
      names = {};
      for (int half = 0; half < 2; half++) begin
        if (entry_owner.exists(2 * word_index + half)) begin
          names.push_back(entry_owner[2*word_index+half]);
        end
      end
    endfunction

    // Allocation

    function int unsigned alloc_halves(input int unsigned bank, input int unsigned count,
                                       input bit align);
      int unsigned first;
      first = next_half[bank];
      if (align && first[0]) first++;
      next_half[bank] = first + count;
      if (next_half[bank] > 2 * NodeRows[bank]) begin
        $error("image: node bank %0d full (%0d half rows of %0d)", bank, next_half[bank],
               2 * NodeRows[bank]);
        overflow++;
      end
      return first;
    endfunction

    // A result array starts on a word, so an array leaf's result base is even
    // and its bit 0 never reads as the inline mark
    function int unsigned alloc_entries(input int unsigned count);
      int unsigned first;
      first = next_entry + next_entry % 2;
      next_entry = first + count;
      if (next_entry > 2 * ResultWords) begin
        $error("image: result memory full (%0d entries of %0d)", next_entry, 2 * ResultWords);
        overflow++;
      end
      return first;
    endfunction

    function void put_entry(input int unsigned index, input gbl_fwd_t fwd, input string name);
      gbl_result_entry_t value;
      value.rsvd = 1'b0;
      value.fwd = fwd;
      entry[index] = value;
      entry_owner[index] = name;
      route_entry[name] = index;
    endfunction

    // Trie

    // Place the node of one path and, below it, its children. The node's own
    // word goes at (bank, row, half); half is ignored for a full node.
    function void place_node(input bit [VrfWidth-1:0] vrf, input bit family,
                             input int unsigned level, input bit [127:0] path,
                             ref gbl_image_route_t routes[$], input int unsigned row,
                             input int unsigned half, input bit leaf);
      int unsigned first_bit;
      int unsigned child_bit;
      int unsigned last;
      int unsigned length;
      int unsigned position;
      int unsigned chunk;
      int unsigned results;
      int unsigned result_base;
      int unsigned index;
      int unsigned count;
      int unsigned child_base;
      int unsigned slot;
      int unsigned prefixes;
      int unsigned pct;
      bit [InternalBits-1:0] internal;
      bit [ChildBits-1:0] child;
      bit all_leaf;
      bit use_inline;
      int route_at_position[int];
      int route_at_child[int];
      int unsigned child_routes[int];
      bit child_full[int];
      int unsigned inline_positions[$];
      gbl_fwd_t inline_fwds[$];
      gbl_image_route_t subset[$];
      gbl_node_t node;
      gbl_leaf_t leaf_word;
      gbl_image_node_loc_t loc;
      bit [MntDataWidth-1:0] node_bits;

      first_bit = level * Stride;
      child_bit = first_bit + Stride;
      last = ref_last_level(family);
      internal = '0;
      child = '0;

      // Internal prefixes, children and full-length prefixes
      foreach (routes[i]) begin
        chunk = ref_chunk(routes[i].key_bits, level);
        if (routes[i].key_len < child_bit) begin
          length = routes[i].key_len - first_bit;
          position = (1 << length) - 1 + ((length == 0) ? 0 : (chunk >> (Stride - length)));
          internal[position] = 1'b1;
          route_at_position[position] = i;
        end else begin
          if (level == last && routes[i].key_len != child_bit) begin
            $error("image: route %s longer than the trie", routes[i].name);
          end
          child[chunk] = 1'b1;
          if (level == last) route_at_child[chunk] = i;
        end
      end

      // Prefix part form. A leaf on the last level that holds a full-length
      // prefix has no array form.
      prefixes = $countones(internal) + ((level == last) ? $countones(child) : 0);
      pct = (level == 0) ? inline_root_pct : inline_pct;
      use_inline = inline_parts && InlineLeaves && prefixes <= InlineSlots &&
          (leaf || img_prefix_part_low());
      if (use_inline && !(leaf && level == last && child != '0))
        use_inline = $urandom_range(99) < pct;

      // Result array: internal prefixes in position order, then full-length ones
      results = use_inline ? 0 : prefixes;
      result_base = (results == 0) ? 0 : alloc_entries(results);
      index = result_base;
      for (int p = 0; p < InternalBits; p++) begin
        if (!internal[p]) continue;
        if (use_inline) begin
          inline_positions.push_back(p);
          inline_fwds.push_back(routes[route_at_position[p]].fwd);
        end else begin
          put_entry(index, routes[route_at_position[p]].fwd, routes[route_at_position[p]].name);
          index++;
        end
      end
      if (level == last) begin
        for (int c = 0; c < ChildBits; c++) begin
          if (!child[c]) continue;
          if (use_inline) begin
            inline_positions.push_back(InlineFullPos + c);
            inline_fwds.push_back(routes[route_at_child[c]].fwd);
          end else begin
            put_entry(index, routes[route_at_child[c]].fwd, routes[route_at_child[c]].name);
            index++;
          end
        end
      end

      // Children: all leaves when none of them has children of its own. A
      // last-level child's full-length prefixes count as its children unless
      // they can go inline.
      child_base = 0;
      all_leaf   = 1'b1;
      if (level != last && child != '0) begin
        foreach (routes[i]) begin
          if (routes[i].key_len < child_bit) continue;
          chunk = ref_chunk(routes[i].key_bits, level);
          if (!child_routes.exists(chunk)) child_routes[chunk] = 0;
          child_routes[chunk]++;
          if (routes[i].key_len >= child_bit + Stride) child_full[chunk] = 1'b1;
        end
        foreach (child_full[c]) begin
          if (level + 1 != last || !inline_parts || !InlineLeaves || child_routes[c] > InlineSlots)
            all_leaf = 1'b0;
        end
        count = $countones(child);
        child_base = all_leaf ? alloc_halves(level + 1, count, 1'b0) :
            alloc_halves(level + 1, 2 * count, 1'b1);
        slot = 0;
        for (int c = 0; c < ChildBits; c++) begin
          if (!child[c]) continue;
          subset = {};
          foreach (routes[i]) begin
            if (routes[i].key_len >= child_bit && ref_chunk(routes[i].key_bits, level) == c) begin
              subset.push_back(routes[i]);
            end
          end
          if (all_leaf) begin
            place_node(vrf, family, level + 1, subset[0].key_bits, subset, (child_base + slot) / 2,
                       (child_base + slot) % 2, 1'b1);
          end else begin
            place_node(vrf, family, level + 1, subset[0].key_bits, subset, child_base / 2 + slot, 0,
                       1'b0);
          end
          slot++;
        end
      end

      // Own word
      loc.found = 1'b1;
      loc.leaf = leaf;
      loc.table_id = int'(TblNode0) + level;
      loc.row = row;
      loc.half = leaf ? half : 0;
      node_loc[loc_name(vrf, family, level, path)] = loc;
      if (!node_row.exists(level) || !node_row[level].exists(row)) node_row[level][row] = '0;
      if (leaf) begin
        if (child != '0 && !(use_inline && level == last))
          $error("image: leaf with children at level %0d", level);
        if (use_inline) begin
          leaf_word = img_inline_leaf(inline_positions, inline_fwds);
          inline_leaves++;
        end else begin
          leaf_word.internal_bitmap = internal;
          leaf_word.result_base = ResultPtrWidth'(result_base);
        end
        node_row[level][row] = img_put_leaf(node_row[level][row], half, leaf_word);
        row_leaf[level][row] = 1'b1;
        leaf_nodes++;
      end else begin
        // With an inline prefix part the last level's child bitmap is zero
        node.child_bitmap = (use_inline && level == last) ? '0 : child;
        node.internal_bitmap = use_inline ? '0 : internal;
        node.result_base = use_inline ? '0 : ResultPtrWidth'(result_base);
        node.child_base = NodePtrWidth'(child_base);
        node.child_leaf = all_leaf && child != '0 && level != last;
        node_bits = MntDataWidth'(node);
        if (use_inline) begin
          node_bits = node_bits | MntDataWidth'(img_inline_leaf(inline_positions, inline_fwds));
          inline_nodes++;
        end
        node_row[level][row] = img_with_parity(node_bits, RowWidth);
        row_leaf[level][row] = 1'b0;
        full_nodes++;
      end
    endfunction

    function void build_trie();
      int roots[$];
      gbl_ref_route_t routes[$];
      gbl_image_route_t placed[$];
      gbl_image_route_t route;
      bit [VrfWidth-1:0] vrf;
      bit family;

      model.used_roots(roots);
      roots.sort();
      foreach (roots[r]) begin
        vrf = VrfWidth'(roots[r] / 2);
        family = bit'(roots[r] % 2);
        if (int'(vrf) >= VrfCount) begin
          $error("image: VRF %0d has routes but is out of range", vrf);
          continue;
        end
        model.trie_routes(vrf, family, routes);
        placed = {};
        foreach (routes[i]) begin
          route.key_bits = ref_key_bits(family, routes[i].addr);
          route.key_len = ref_key_len(family, routes[i].len);
          route.fwd = routes[i].fwd;
          route.name = gbl_ref_model::route_name(vrf, family, routes[i].len, routes[i].addr);
          placed.push_back(route);
        end
        place_node(vrf, family, 0, '0, placed, int'(family) * VrfCount + int'(vrf), 0, 1'b0);
      end
    endfunction

    // Emission

    function void push(input int unsigned table_id, input int unsigned row,
                       input bit [MntDataWidth-1:0] word, input bit verbatim);
      gbl_image_write_t write;
      write.table_id = TableIdWidth'(table_id);
      write.row = row;
      write.word = word;
      write.parity_mode = (verbatim || verbatim_all) ? RawParityVerbatim : RawParityCompute;
      writes.push_back(write);
    endfunction

    function void emit_trie();
      gbl_result_entry_t low;
      gbl_result_entry_t high;
      bit done[int];
      int word_index;
      foreach (node_row[bank, row]) begin
        push(int'(TblNode0) + bank, row, node_row[bank][row], row_leaf[bank][row]);
      end
      foreach (entry[index]) begin
        word_index = index / 2;
        if (done.exists(word_index)) continue;
        done[word_index] = 1'b1;
        low = entry.exists(2 * word_index) ? entry[2*word_index] : '0;
        high = entry.exists(2 * word_index + 1) ? entry[2*word_index+1] : '0;
        push(TblResult, word_index, img_result_word(low, high), 1'b0);
      end
    endfunction

    function void emit_seeds();
      foreach (model.seed[vrf]) push(TblSeed, vrf, img_seed_word(model.seed[vrf]), 1'b0);
    endfunction

    function void emit_groups();
      foreach (model.und_group[index]) begin
        push(TblUndGroup, index, img_group_word(model.und_group[index]), 1'b0);
      end
      foreach (model.ovl_group[index]) begin
        push(TblOvlGroup, index, img_group_word(model.ovl_group[index]), 1'b0);
      end
      foreach (model.und_bucket[index]) begin
        push(TblUndBucket, index, img_bucket_word(model.und_bucket[index]), 1'b0);
      end
      foreach (model.ovl_bucket[index]) begin
        push(TblOvlBucket, index, img_bucket_word(model.ovl_bucket[index]), 1'b0);
      end
    endfunction

    function void emit_nexthops();
      foreach (model.nexthop[index]) begin
        push(TblNexthopA, index, img_nexthop_word(model.nexthop[index]), 1'b0);
        push(TblNexthopB, index, img_nexthop_word(model.nexthop[index]), 1'b0);
      end
    endfunction

    // Whole image from the model
    function void build();
      clear();
      build_trie();
      emit_trie();
      emit_seeds();
      emit_groups();
      emit_nexthops();
    endfunction

    // The walk of a lookup through the built words, as the trie layout gives
    // it, independent of the placement above. Returns whether a prefix matched
    // and its length and forwarding index.
    function bit walk(input bit [VrfWidth-1:0] vrf, input bit family, input bit [127:0] addr,
                      output int unsigned len, output gbl_fwd_t fwd);
      bit [127:0] key_bits;
      bit [MntDataWidth-1:0] row_word;
      bit [LeafWidth-1:0] part_bits;
      gbl_node_t node;
      gbl_leaf_t leaf;
      gbl_leaf_inline_t part;
      int unsigned level;
      int unsigned last;
      int unsigned pad;
      int unsigned chunk;
      int unsigned row;
      int unsigned half;
      int unsigned position;
      int unsigned below;
      int unsigned index;
      bit is_leaf;
      bit hit;
      bit part_inline;

      key_bits = ref_key_bits(family, addr);
      last = ref_last_level(family);
      pad = ref_pad(family);
      hit = 1'b0;
      len = 0;
      fwd = '0;
      row = int'(family) * VrfCount + int'(vrf);
      half = 0;
      is_leaf = 1'b0;
      for (level = 0; level <= last; level++) begin
        row_word = (node_row.exists(level) && node_row[level].exists(row)) ? node_row[level][row] :
            '0;
        chunk = ref_chunk(key_bits, level);
        if (is_leaf) begin
          part_bits = row_word[half*HalfWidth+:LeafWidth];
          node = '0;
        end else begin
          node = gbl_node_t'(row_word[NodeWidth-1:0]);
          part_bits = img_prefix_part_low() ? row_word[LeafWidth-1:0] : '0;
        end
        part = gbl_leaf_inline_t'(LeafInlineWidth'(part_bits));
        part_inline = InlineLeaves && part.is_inline && (is_leaf || img_prefix_part_low());

        if (part_inline) begin
          // The last entry whose position lies on the key's path wins
          for (int i = 0; i < InlineSlots; i++) begin
            if (i >= int'(part.count)) break;
            position = part.entry[i].pos;
            if (position >= InlineFullPos) begin
              if (level == last && chunk == position - InlineFullPos) begin
                hit = 1'b1;
                len = (level + 1) * Stride - pad;
                fwd = part.entry[i].fwd;
              end
            end else begin
              for (int j = 0; j < Stride; j++) begin
                if (position == (1 << j) - 1 + (chunk >> (Stride - j)) &&
                    position < (2 << j) - 1) begin
                  hit = 1'b1;
                  len = level * Stride + j - pad;
                  fwd = part.entry[i].fwd;
                end
              end
            end
          end
        end else begin
          if (is_leaf) begin
            leaf = gbl_leaf_t'(part_bits);
            node.internal_bitmap = leaf.internal_bitmap;
            node.result_base = leaf.result_base;
          end
          for (int j = 0; j < Stride; j++) begin
            position = (1 << j) - 1 + (chunk >> (Stride - j));
            if (!node.internal_bitmap[position]) continue;
            below = 0;
            for (int p = 0; p < int'(position); p++) below += node.internal_bitmap[p];
            index = int'(node.result_base) + below;
            hit   = 1'b1;
            len   = level * Stride + j - pad;
            fwd   = entry.exists(index) ? entry[index].fwd : '0;
          end
          if (level == last && !is_leaf && node.child_bitmap[chunk]) begin
            below = $countones(node.internal_bitmap);
            for (int c = 0; c < int'(chunk); c++) below += node.child_bitmap[c];
            index = int'(node.result_base) + below;
            hit   = 1'b1;
            len   = (level + 1) * Stride - pad;
            fwd   = entry.exists(index) ? entry[index].fwd : '0;
          end
        end

        // Next level
        if (is_leaf || level == last || !node.child_bitmap[chunk]) break;
        below = 0;
        for (int c = 0; c < int'(chunk); c++) below += node.child_bitmap[c];
        if (node.child_leaf) begin
          row = (int'(node.child_base) + below) / 2;
          half = (int'(node.child_base) + below) % 2;
          is_leaf = 1'b1;
        end else begin
          row = int'(node.child_base) / 2 + below;
          half = 0;
          is_leaf = 1'b0;
        end
      end
      return hit;
    endfunction

    // Trie and result memory in bits per trie prefix, as allocated
    function real bits_per_prefix(input int unsigned prefixes);
      longint unsigned bits;
      bits = 0;
      for (int bank = 1; bank < Levels; bank++) bits += longint'(next_half[bank]) * HalfWidth;
      bits += longint'((next_entry + 1) / 2) * ResultWordWidth;
      return (prefixes == 0) ? 0.0 : real'(bits) / real'(prefixes);
    endfunction

  endclass

endpackage
