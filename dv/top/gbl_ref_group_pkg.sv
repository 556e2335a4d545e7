// Group engine reference: groups, members, quotas, buckets, down bits and the aging scan
package gbl_ref_group_pkg;

  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_ref_pkg::*;

  localparam int NoSlot = -1;

  // Completion statuses a command may give, one bit per status code
  typedef bit [15:0] grp_status_set_t;

  function automatic grp_status_set_t grp_only(input gbl_status_e status);
    return grp_status_set_t'(1) << int'(status);
  endfunction

  function automatic string grp_status_text(input grp_status_set_t set);
    string text;
    text = "";
    for (int s = 0; s < 16; s++) begin
      if (set[s]) text = {text, (text == "") ? "" : " or ", $sformatf("%02h", s)};
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Level geometry
  // ---------------------------------------------------------------------------

  function automatic int unsigned grp_groups(input int unsigned level);
    return (level == LvlOverlay) ? OverlayGroups : UnderlayGroups;
  endfunction

  function automatic int unsigned grp_buckets(input int unsigned level);
    return (level == LvlOverlay) ? OverlayBuckets : UnderlayBuckets;
  endfunction

  // Member table rows equal the level's buckets
  function automatic int unsigned grp_member_rows(input int unsigned level);
    return grp_buckets(level);
  endfunction

  function automatic int unsigned grp_targets(input int unsigned level);
    return (level == LvlOverlay) ? UnderlayGroups : NexthopCount;
  endfunction

  function automatic int unsigned grp_group_table(input int unsigned level);
    return (level == LvlOverlay) ? int'(TblOvlGroup) : int'(TblUndGroup);
  endfunction

  function automatic int unsigned grp_bucket_table(input int unsigned level);
    return (level == LvlOverlay) ? int'(TblOvlBucket) : int'(TblUndBucket);
  endfunction

  function automatic int unsigned grp_activity_table(input int unsigned level);
    return (level == LvlOverlay) ? int'(TblOvlActivity) : int'(TblUndActivity);
  endfunction

  function automatic int unsigned grp_member_table(input int unsigned level);
    return (level == LvlOverlay) ? int'(TblOvlMember) : int'(TblUndMember);
  endfunction

  function automatic string grp_level_name(input int unsigned level);
    return (level == LvlOverlay) ? "overlay" : "underlay";
  endfunction

  function automatic bit grp_overlap(input longint first_base, input longint first_count,
                                     input longint second_base, input longint second_count);
    return first_base < second_base + second_count && second_base < first_base + first_count;
  endfunction

  // ---------------------------------------------------------------------------
  // One group
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          valid;
    int unsigned target;
    int unsigned weight;
    int unsigned quota;
    int unsigned count;
  } grp_member_t;

  class gbl_ref_group;
    bit          valid;
    bit          resilient;
    int unsigned hash_sel;
    int unsigned log2_size;
    int unsigned bucket_base;
    int unsigned member_base;
    int unsigned member_limit;
    grp_member_t member       [];
    // Member slot per bucket offset; NoSlot is no owner or no backup
    int          primary      [];
    int          backup       [];

    function new();
      valid = 1'b0;
      resilient = 1'b0;
      hash_sel = 0;
      log2_size = 0;
      bucket_base = 0;
      member_base = 0;
      member_limit = 0;
    endfunction

    function int unsigned size();
      return 1 << log2_size;
    endfunction

    function gbl_ref_group clone();
      gbl_ref_group copy;
      copy = new();
      copy.valid = valid;
      copy.resilient = resilient;
      copy.hash_sel = hash_sel;
      copy.log2_size = log2_size;
      copy.bucket_base = bucket_base;
      copy.member_base = member_base;
      copy.member_limit = member_limit;
      copy.member = member;
      copy.primary = primary;
      copy.backup = backup;
      return copy;
    endfunction

    function int members();
      int count;
      count = 0;
      foreach (member[s]) if (member[s].valid) count++;
      return count;
    endfunction

    function longint unsigned total_weight();
      longint unsigned total;
      total = 0;
      foreach (member[s]) if (member[s].valid) total += member[s].weight;
      return total;
    endfunction

    function bit any_above();
      foreach (member[s]) if (member[s].valid && member[s].count > member[s].quota) return 1'b1;
      return 1'b0;
    endfunction

    function bit any_below();
      foreach (member[s]) if (member[s].valid && member[s].count < member[s].quota) return 1'b1;
      return 1'b0;
    endfunction

    function int ownerless();
      int count;
      count = 0;
      foreach (primary[b]) if (primary[b] < 0) count++;
      return count;
    endfunction

    // Buckets owned by a slot, counted from the buckets themselves
    function int owned(input int slot);
      int count;
      count = 0;
      foreach (primary[b]) if (primary[b] == slot) count++;
      return count;
    endfunction

    // Takes another state in place, so references to this group stay current
    function void copy_from(input gbl_ref_group other);
      valid = other.valid;
      resilient = other.resilient;
      hash_sel = other.hash_sel;
      log2_size = other.log2_size;
      bucket_base = other.bucket_base;
      member_base = other.member_base;
      member_limit = other.member_limit;
      member = other.member;
      primary = other.primary;
      backup = other.backup;
    endfunction

    function bit same_buckets(input gbl_ref_group other);
      if (other.primary.size() != primary.size()) return 1'b0;
      foreach (primary[b]) begin
        if (primary[b] != other.primary[b] || backup[b] != other.backup[b]) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // One way a member command can leave its group when bucket rows have bad
  // parity: the rows it read are rebuilt and reported, the rest keep their word
  class gbl_ref_group_outcome;
    gbl_ref_group group;
    int unsigned  read_rows[$];
    int unsigned  kept_rows[$];
  endclass

  // ---------------------------------------------------------------------------
  // Both levels, published into the lookup model
  // ---------------------------------------------------------------------------

  class gbl_ref_group_model;
    gbl_ref_model model;
    gbl_ref_group und[int];
    gbl_ref_group ovl[int];
    // Outcomes of the last member command, the one taken first
    gbl_ref_group_outcome outcomes[$];
    int unsigned outcome_level;
    int unsigned outcome_index;
    int outcome_taken;

    function new(input gbl_ref_model target);
      model = target;
      outcome_taken = -1;
    endfunction

    function gbl_ref_group get(input int unsigned level, input int unsigned index);
      if (level == LvlOverlay) return ovl.exists(index) ? ovl[index] : null;
      return und.exists(index) ? und[index] : null;
    endfunction

    function void put(input int unsigned level, input int unsigned index,
                      input gbl_ref_group group);
      if (level == LvlOverlay) ovl[index] = group;
      else und[index] = group;
    endfunction

    // Bad parity of bucket rows, kept with the lookup model's marks
    function bit bad_row(input int unsigned level, input int unsigned row);
      if (level == LvlOverlay) return model.bad_ovl_bucket.exists(row);
      return model.bad_und_bucket.exists(row);
    endfunction

    // Rows a command writes afresh lose their marks
    function void clear_bad_rows(input int unsigned level, input int unsigned base,
                                 input int unsigned count);
      for (int unsigned r = base; r < base + count; r++) begin
        if (level == LvlOverlay) model.bad_ovl_bucket.delete(r);
        else model.bad_und_bucket.delete(r);
      end
    endfunction

    function void set_bad_row(input int unsigned level, input int unsigned row);
      if (level == LvlOverlay) model.bad_ovl_bucket[row] = 1'b1;
      else model.bad_und_bucket[row] = 1'b1;
    endfunction

    function bit is_valid(input int unsigned level, input int unsigned index);
      gbl_ref_group group;
      group = get(level, index);
      return group != null && group.valid;
    endfunction

    // Rules

    // Every overlay member counts as a port of its own
    function int port_of(input int unsigned level, input gbl_ref_group group, input int slot);
      if (level == LvlOverlay) return 100000 + slot;
      return int'(model.nexthop_at(group.member[slot].target).port);
    endfunction

    // Rule B: next valid member after the primary on another port, else the next valid member
    function int rule_b(input int unsigned level, input gbl_ref_group group, input int primary);
      int first;
      int slot;
      int limit;
      first = NoSlot;
      limit = int'(group.member_limit);
      for (int step = 1; step < limit; step++) begin
        slot = primary + step;
        if (slot >= limit) slot -= limit;
        if (!group.member[slot].valid) continue;
        if (first == NoSlot) first = slot;
        if (port_of(level, group, slot) != port_of(level, group, primary)) return slot;
      end
      return first;
    endfunction

    // Rule A: the valid member with the lowest slot below its quota
    function int rule_a(input gbl_ref_group group);
      foreach (group.member[slot]) begin
        if (group.member[slot].valid && group.member[slot].count < group.member[slot].quota)
          return slot;
      end
      return NoSlot;
    endfunction

    // Cumulative rounding over the valid members in slot order
    function void set_quotas(input gbl_ref_group group);
      longint unsigned total;
      longint unsigned cumulative;
      longint unsigned bound;
      longint unsigned previous;
      longint unsigned size;
      size = group.size();
      total = group.total_weight();
      cumulative = 0;
      previous = 0;
      foreach (group.member[slot]) begin
        if (!group.member[slot].valid) begin
          group.member[slot].quota = 0;
          continue;
        end
        cumulative += group.member[slot].weight;
        bound = (total == 0) ? 0 : (2 * size * cumulative + total) / (2 * total);
        group.member[slot].quota = int'(bound - previous);
        previous = bound;
      end
    endfunction

    // A primary by rule A and a backup by rule B; no owner is the empty word
    function void assign_bucket(input int unsigned level, input gbl_ref_group group,
                                input int bucket);
      int slot;
      slot = rule_a(group);
      if (slot == NoSlot) begin
        group.primary[bucket] = NoSlot;
        group.backup[bucket]  = NoSlot;
        return;
      end
      group.member[slot].count++;
      group.primary[bucket] = slot;
      group.backup[bucket]  = rule_b(level, group, slot);
    endfunction

    // Member pass in bucket order. A bad row that is read is rebuilt as if it
    // had no owner, and its lost owner keeps the bucket in its count. A row
    // left unread keeps its word, which we allow only where the word cannot
    // matter: never in a remove, which must find every reference to the
    // member, and in an add or weight change only while every bucket has an
    // owner or once no member is below quota. Returns 0 when not allowed.
    function bit member_pass(input int unsigned level, input gbl_ref_group group,
                             input int remove_slot, input bit unread[int]);
      int unsigned row;
      bit all_owned;
      bit rebuild;
      all_owned = group.ownerless() == 0;
      foreach (group.primary[b]) begin
        row = group.bucket_base + b;
        if (bad_row(level, row) && unread.exists(row)) begin
          if (remove_slot >= 0) return 1'b0;
          if (!all_owned && rule_a(group) != NoSlot) return 1'b0;
          continue;
        end
        if (remove_slot >= 0) rebuild = group.primary[b] == remove_slot;
        else rebuild = group.primary[b] < 0;
        if (rebuild || bad_row(level, row)) assign_bucket(level, group, b);
        else if (remove_slot >= 0 && group.primary[b] >= 0 && group.backup[b] == remove_slot)
          group.backup[b] = rule_b(level, group, group.primary[b]);
      end
      return 1'b1;
    endfunction

    // Every allowed outcome of the pass over the group's bad rows, the full
    // read first, which the group takes. Past six bad rows only the full read
    // is kept.
    function void member_outcomes(input int unsigned level, input int unsigned index,
                                  input gbl_ref_group group, input int remove_slot);
      gbl_ref_group_outcome outcome;
      int unsigned bad[$];
      bit unread[int];
      int choices;
      outcomes.delete();
      for (int unsigned b = 0; b < group.size(); b++)
      if (bad_row(level, group.bucket_base + b)) bad.push_back(group.bucket_base + b);
      choices = (bad.size() <= 6) ? (1 << bad.size()) : 1;
      for (int mask = 0; mask < choices; mask++) begin
        unread.delete();
        foreach (bad[i]) if (mask[i]) unread[bad[i]] = 1'b1;
        outcome = new();
        outcome.group = group.clone();
        if (!member_pass(level, outcome.group, remove_slot, unread)) continue;
        foreach (bad[i]) begin
          if (mask[i]) outcome.kept_rows.push_back(bad[i]);
          else outcome.read_rows.push_back(bad[i]);
        end
        outcomes.push_back(outcome);
      end
      outcome_level = level;
      outcome_index = index;
      take_outcome(0);
    endfunction

    // The group and the row marks follow one outcome of the last member command
    function void take_outcome(input int choice);
      gbl_ref_group group;
      group = get(outcome_level, outcome_index);
      group.copy_from(outcomes[choice].group.clone());
      foreach (outcomes[choice].read_rows[i])
      clear_bad_rows(outcome_level, outcomes[choice].read_rows[i], 1);
      foreach (outcomes[choice].kept_rows[i])
      set_bad_row(outcome_level, outcomes[choice].kept_rows[i]);
      outcome_taken = choice;
    endfunction

    // Bad rows the taken outcome of the group's last member command read
    function void read_rows(input int unsigned level, input int unsigned index,
                            ref int unsigned rows[$]);
      rows.delete();
      if (outcome_taken < 0 || level != outcome_level || index != outcome_index) return;
      rows = outcomes[outcome_taken].read_rows;
    endfunction

    function void forget_outcomes();
      outcomes.delete();
      outcome_taken = -1;
    endfunction

    // Commands. Each returns the statuses the specification allows and applies
    // itself only when that is ok alone.

    function grp_status_set_t create(input int unsigned level, input int unsigned index,
                                     input int unsigned bucket_base, input int unsigned member_base,
                                     input int unsigned member_limit, input int unsigned log2_size,
                                     input int unsigned hash_sel, input bit resilient);
      grp_status_set_t allowed;
      gbl_ref_group group;
      gbl_ref_group other;
      longint size;
      forget_outcomes();
      allowed = '0;
      if (index >= grp_groups(level)) return grp_only(StRange);
      if (is_valid(level, index)) return grp_only(StExists);
      size = longint'(1) << log2_size;
      if (log2_size < GroupLog2Min || log2_size > GroupLog2Max) allowed |= grp_only(StRange);
      else if (longint'(bucket_base) + size > grp_buckets(level)) allowed |= grp_only(StRange);
      if (member_limit < 1 || member_limit > MemberCount) allowed |= grp_only(StRange);
      if (longint'(member_base) + member_limit > grp_member_rows(level))
        allowed |= grp_only(StRange);
      for (int g = 0; g < int'(grp_groups(level)); g++) begin
        if (g == int'(index)) continue;
        other = get(level, g);
        if (other == null || !other.valid) continue;
        if (grp_overlap(
                bucket_base, size, other.bucket_base, other.size()
            ) || grp_overlap(
                member_base, member_limit, other.member_base, other.member_limit
            ))
          allowed |= grp_only(StRange);
      end
      if (allowed != 0) return allowed;

      group = new();
      group.valid = 1'b1;
      group.resilient = resilient;
      group.hash_sel = hash_sel;
      group.log2_size = log2_size;
      group.bucket_base = bucket_base;
      group.member_base = member_base;
      group.member_limit = member_limit;
      group.member = new[member_limit];
      foreach (group.member[s]) group.member[s] = '{1'b0, 0, 0, 0, 0};
      group.primary = new[group.size()];
      group.backup  = new[group.size()];
      foreach (group.primary[b]) begin
        group.primary[b] = NoSlot;
        group.backup[b]  = NoSlot;
      end
      put(level, index, group);
      clear_bad_rows(level, bucket_base, group.size());
      return grp_only(StOk);
    endfunction

    function grp_status_set_t delete(input int unsigned level, input int unsigned index);
      gbl_ref_group group;
      forget_outcomes();
      if (index >= grp_groups(level)) return grp_only(StRange);
      if (!is_valid(level, index)) return grp_only(StNotFound);
      group = get(level, index);
      group.valid = 1'b0;
      return grp_only(StOk);
    endfunction

    function grp_status_set_t add(input int unsigned level, input int unsigned index,
                                  input int unsigned slot, input int unsigned target,
                                  input int unsigned weight);
      gbl_ref_group group;
      bit empty;
      forget_outcomes();
      if (index >= grp_groups(level)) return grp_only(StRange);
      if (!is_valid(level, index)) return grp_only(StNotFound);
      group = get(level, index);
      if (slot >= group.member_limit || target >= grp_targets(level)) return grp_only(StRange);
      if (group.member[slot].valid) return grp_only(StExists);

      empty = group.members() == 0;
      group.member[slot] = '{1'b1, target, weight, 0, 0};
      set_quotas(group);
      member_outcomes(level, index, group, NoSlot);
      if (level == LvlUnderlay && empty) model.down[index] = 1'b0;
      return grp_only(StOk);
    endfunction

    // A slot at or above the member limit is out of range and not a valid member both
    function grp_status_set_t remove(input int unsigned level, input int unsigned index,
                                     input int unsigned slot);
      gbl_ref_group group;
      forget_outcomes();
      if (index >= grp_groups(level)) return grp_only(StRange);
      if (!is_valid(level, index)) return grp_only(StNotFound);
      group = get(level, index);
      if (slot >= group.member_limit) return grp_only(StRange) | grp_only(StNotFound);
      if (!group.member[slot].valid) return grp_only(StNotFound);

      group.member[slot] = '{1'b0, 0, 0, 0, 0};
      set_quotas(group);
      member_outcomes(level, index, group, int'(slot));
      if (level == LvlUnderlay && group.members() == 0) model.down[index] = 1'b1;
      return grp_only(StOk);
    endfunction

    function grp_status_set_t weight(input int unsigned level, input int unsigned index,
                                     input int unsigned slot, input int unsigned value);
      gbl_ref_group group;
      forget_outcomes();
      if (index >= grp_groups(level)) return grp_only(StRange);
      if (!is_valid(level, index)) return grp_only(StNotFound);
      group = get(level, index);
      if (slot >= group.member_limit) return grp_only(StRange) | grp_only(StNotFound);
      if (!group.member[slot].valid) return grp_only(StNotFound);
      group.member[slot].weight = value;
      set_quotas(group);
      member_outcomes(level, index, group, NoSlot);
      return grp_only(StOk);
    endfunction

    function grp_status_set_t swap(input int unsigned level, input int unsigned index,
                                   input int unsigned bucket_base, input int unsigned log2_size);
      grp_status_set_t allowed;
      gbl_ref_group group;
      gbl_ref_group other;
      longint size;
      forget_outcomes();
      if (index >= grp_groups(level)) return grp_only(StRange);
      if (!is_valid(level, index)) return grp_only(StNotFound);
      allowed = '0;
      size = longint'(1) << log2_size;
      if (get(level, index).member_limit == 0) allowed |= grp_only(StRange);
      if (log2_size < GroupLog2Min || log2_size > GroupLog2Max) allowed |= grp_only(StRange);
      else if (longint'(bucket_base) + size > grp_buckets(level)) allowed |= grp_only(StRange);
      // The swapped group's own old region counts too
      for (int g = 0; g < int'(grp_groups(level)); g++) begin
        other = get(level, g);
        if (other == null || !other.valid) continue;
        if (grp_overlap(bucket_base, size, other.bucket_base, other.size()))
          allowed |= grp_only(StRange);
      end
      if (allowed != 0) return allowed;

      group = get(level, index);
      group.bucket_base = bucket_base;
      group.log2_size = log2_size;
      group.primary = new[group.size()];
      group.backup = new[group.size()];
      foreach (group.member[s]) group.member[s].count = 0;
      set_quotas(group);
      foreach (group.primary[b]) begin
        group.primary[b] = NoSlot;
        group.backup[b]  = NoSlot;
        assign_bucket(level, group, b);
      end
      clear_bad_rows(level, bucket_base, group.size());
      return grp_only(StOk);
    endfunction

    // Words

    function gbl_group_t entry_of(input gbl_ref_group group);
      gbl_group_t entry;
      entry = '0;
      entry.valid = group.valid;
      entry.resilient = group.resilient;
      entry.hash_sel = gbl_hash_sel_e'(group.hash_sel);
      entry.log2_size = Log2SizeWidth'(group.log2_size);
      entry.bucket_base = BucketPtrWidth'(group.bucket_base);
      entry.member_base = BucketPtrWidth'(group.member_base);
      entry.member_limit = MemberLimitWidth'(group.member_limit);
      return entry;
    endfunction

    function gbl_member_ref_t reference(input gbl_ref_group group, input int slot);
      gbl_member_ref_t value;
      value = '0;
      if (slot < 0) return value;
      value.valid  = 1'b1;
      value.slot   = MemberIdxWidth'(slot);
      value.target = 16'(group.member[slot].target);
      return value;
    endfunction

    function gbl_bucket_t bucket_of(input gbl_ref_group group, input int bucket);
      gbl_bucket_t value;
      value.primary = reference(group, group.primary[bucket]);
      value.backup  = reference(group, group.backup[bucket]);
      return value;
    endfunction

    // The backup choice is left out, as software should not rely on it
    function gbl_member_t member_of(input gbl_ref_group group, input int slot);
      gbl_member_t value;
      value = '0;
      if (!group.member[slot].valid) return value;
      value.valid  = 1'b1;
      value.target = 16'(group.member[slot].target);
      value.weight = WeightWidth'(group.member[slot].weight);
      value.quota  = GroupSizeWidth'(group.member[slot].quota);
      value.count  = GroupSizeWidth'(group.member[slot].count);
      return value;
    endfunction

    // Group entry and every bucket of the region into the lookup model
    function void publish(input int unsigned level, input int unsigned index);
      gbl_ref_group group;
      group = get(level, index);
      if (group == null) return;
      if (level == LvlOverlay) model.ovl_group[index] = entry_of(group);
      else model.und_group[index] = entry_of(group);
      if (!group.valid) return;
      foreach (group.primary[b]) begin
        if (level == LvlOverlay) model.ovl_bucket[group.bucket_base+b] = bucket_of(group, b);
        else model.und_bucket[group.bucket_base+b] = bucket_of(group, b);
      end
    endfunction

    // Aging scan

    function void choices(input int unsigned level, input gbl_ref_group group, ref int choice[]);
      choice = new[group.member_limit];
      foreach (choice[s]) choice[s] = group.member[s].valid ? rule_b(level, group, s) : NoSlot;
    endfunction

    // One visit. A hot bucket is never idle, so it is not moved, but its
    // backup rewrite goes ahead.
    function void visit(input int unsigned level, input gbl_ref_group group, input int bucket,
                        input bit hot, ref int choice[]);
      int owner;
      int slot;
      owner = group.primary[bucket];
      if (owner < 0) return;
      if (!hot && group.member[owner].count > group.member[owner].quota) begin
        slot = rule_a(group);
        if (slot != NoSlot) begin
          group.member[owner].count--;
          group.member[slot].count++;
          group.primary[bucket] = slot;
          group.backup[bucket]  = rule_b(level, group, slot);
          return;
        end
      end
      group.backup[bucket] = choice[owner];
    endfunction

    // The scan from bucket start to the end of the group, then one full pass
    function gbl_ref_group converge(input int unsigned level, input gbl_ref_group start_state,
                                    input bit hot[], input int start);
      gbl_ref_group group;
      int choice[];
      group = start_state.clone();
      if (!group.valid || !group.resilient) return group;
      choices(level, group, choice);
      for (int b = start; b < int'(group.size()); b++) visit(level, group, b, hot[b], choice);
      choices(level, group, choice);
      for (int b = 0; b < int'(group.size()); b++) visit(level, group, b, hot[b], choice);
      return group;
    endfunction

    // Every state the scan can settle in, over the bucket it was at when the
    // group last changed. With remove_slot set, the remove lands after visits
    // of the scan from any bucket, for up to two passes.
    function void settle_states(input int unsigned level, input gbl_ref_group start_state,
                                input bit hot[], input int remove_slot,
                                ref gbl_ref_group states[$]);
      gbl_ref_group group;
      gbl_ref_group settled;
      int choice[];
      int size;
      int position;
      bit seen;
      states = {};
      size   = int'(start_state.size());
      for (int start = 0; start < size; start++) begin
        for (int visits = 0; visits <= ((remove_slot >= 0) ? 2 * size : 0); visits++) begin
          group = start_state.clone();
          position = start;
          if (remove_slot >= 0) begin
            choices(level, group, choice);
            for (int v = 0; v < visits; v++) begin
              visit(level, group, position, hot[position], choice);
              position++;
              if (position == size) begin
                position = 0;
                choices(level, group, choice);
              end
            end
            void'(remove_in(level, group, remove_slot));
          end
          settled = converge(level, group, hot, position);
          seen = 1'b0;
          foreach (states[i]) if (states[i].same_buckets(settled)) seen = 1'b1;
          if (!seen) states.push_back(settled);
        end
      end
    endfunction

    // The remove's bucket rewrite on a group outside the model
    function bit remove_in(input int unsigned level, input gbl_ref_group group, input int slot);
      bit unread[int];
      if (!group.member[slot].valid) return 1'b0;
      group.member[slot] = '{1'b0, 0, 0, 0, 0};
      set_quotas(group);
      void'(member_pass(level, group, slot, unread));
      return 1'b1;
    endfunction

    // Unbalanced groups of both levels at the end of a settled pass
    function int unbalanced();
      int count;
      count = 0;
      foreach (und[g]) if (und[g].valid && und[g].resilient && und[g].any_above()) count++;
      foreach (ovl[g]) if (ovl[g].valid && ovl[g].resilient && ovl[g].any_above()) count++;
      return count;
    endfunction
  endclass

  // The specification's example: weights 1, 1 and 2 in 16 buckets give quotas 4, 4 and 8
  function automatic string grp_self_test(input gbl_ref_group_model groups);
    gbl_ref_group group;
    group = new();
    group.valid = 1'b1;
    group.log2_size = 4;
    group.member_limit = 4;
    group.member = new[4];
    group.member[0] = '{1'b1, 1, 1, 0, 0};
    group.member[1] = '{1'b0, 0, 0, 0, 0};
    group.member[2] = '{1'b1, 2, 1, 0, 0};
    group.member[3] = '{1'b1, 3, 2, 0, 0};
    groups.set_quotas(group);
    if (group.member[0].quota != 4 || group.member[2].quota != 4 || group.member[3].quota != 8)
      return $sformatf(
          "model quotas %0d %0d %0d, the specification's example gives 4 4 8",
          group.member[0].quota,
          group.member[2].quota,
          group.member[3].quota
      );
    if (groups.rule_b(LvlOverlay, group, 3) != 0 || groups.rule_b(LvlOverlay, group, 0) != 2)
      return "model rule B does not take the next valid member in cyclic order";
    return "";
  endfunction

  // A copy of the lookup model, for predictions across a change
  function automatic gbl_ref_model grp_model_copy(input gbl_ref_model source);
    gbl_ref_model copy;
    copy = new();
    copy.route_fwd = source.route_fwd;
    copy.long_prefix_built = source.long_prefix_built;
    copy.nexthop = source.nexthop;
    copy.seed = source.seed;
    copy.und_group = source.und_group;
    copy.ovl_group = source.ovl_group;
    copy.und_bucket = source.und_bucket;
    copy.ovl_bucket = source.ovl_bucket;
    copy.down = source.down;
    copy.miss_trap = source.miss_trap;
    copy.miss_code = source.miss_code;
    copy.bad_seed = source.bad_seed;
    copy.bad_und_group = source.bad_und_group;
    copy.bad_ovl_group = source.bad_ovl_group;
    copy.bad_und_bucket = source.bad_und_bucket;
    copy.bad_ovl_bucket = source.bad_ovl_bucket;
    copy.bad_nexthop_a = source.bad_nexthop_a;
    copy.bad_nexthop_b = source.bad_nexthop_b;
    copy.bad_node = source.bad_node;
    copy.bad_result = source.bad_result;
    copy.strict = source.strict;
    return copy;
  endfunction

  // Buckets a key reads: overlay bucket or -1, underlay group and bucket or -1
  function automatic void grp_path(input gbl_ref_model model, input gbl_key_t key,
                                   output int overlay_bucket, output int underlay_group,
                                   output int underlay_bucket);
    gbl_ref_route_t route;
    gbl_match_src_e source;
    gbl_bucket_t bucket;
    int unsigned index;
    bit [31:0] crc32;
    bit [15:0] crc16;
    overlay_bucket  = -1;
    underlay_group  = -1;
    underlay_bucket = -1;
    if (int'(key.vrf) >= VrfCount) return;
    if (!model.longest_match(key.vrf, key.family, key.dst_addr, route, source)) return;
    model.key_hash(key, crc32, crc16);
    if (route.fwd.type_sel == FwdOverlay) begin
      if (model.group_stage(
              LvlOverlay, int'(route.fwd.index), crc32, crc16, bucket, index
          ) != RsnNone) begin
        if (model.group_at(
                LvlOverlay, int'(route.fwd.index)
            ).valid && int'(route.fwd.index) < int'(OverlayGroups))
          overlay_bucket = int'(index);
        return;
      end
      overlay_bucket = int'(index);
      underlay_group = int'(bucket.primary.target);
      if (bucket.backup.valid && model.down.exists(underlay_group) && model.down[underlay_group])
        underlay_group = int'(bucket.backup.target);
    end else if (route.fwd.type_sel == FwdUnderlay) begin
      underlay_group = int'(route.fwd.index);
    end else begin
      return;
    end
    if (model.group_stage(
            LvlUnderlay, underlay_group, crc32, crc16, bucket, index
        ) == RsnNone || (underlay_group < int'(UnderlayGroups) && model.group_at(
            LvlUnderlay, underlay_group
        ).valid))
      underlay_bucket = int'(index);
  endfunction

endpackage
