// One binary buddy pool of the node allocator
//
// We keep one doubly linked free list per order and zone, threaded through the
// first unit of every free block in the pool's own table, with the heads and
// block counts in flops. One operation runs at a time on the table (the initial list
// build, an allocation with its tail give-back, or one piece of a free with its
// buddy merges), and its accesses are issued back to back wherever they do not
// depend on a read. A list head may carry a stale prev link, because the head
// is known from the flops; every other member's prev link is exact. The table
// requests and the record checks are formed in gbl_node_alloc_port, the list
// flops are kept in gbl_node_alloc_lists, the initial blocks are worked out in
// gbl_node_alloc_build, the request slots and block pieces are kept in
// gbl_node_alloc_slot, and the usage counters and the bad record report in
// gbl_node_alloc_report.
//
// A free with keep fills the pool's one-entry hold instead of the lists, and
// the block stays counted as allocated there. A held request answers the
// held block's base and frees the block's units past its own through the free
// slot at once. While a block taken whole from the reserve is out, a request
// with the reserve bit that finds nothing waits for it.
module gbl_node_alloc_pool
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter int unsigned Pool  = 0,
    parameter int unsigned Units = gbl_pool_units(Pool)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    output logic built_o,
    input logic alloc_valid_i,
    output logic alloc_ready_o,
    input logic [UnitsWidth-1:0] alloc_units_i,
    input logic alloc_reserve_i,
    input logic alloc_held_i,
    output logic rsp_valid_o,
    output gbl_alloc_rsp_t rsp_o,
    input logic rsp_ack_i,
    input logic free_valid_i,
    output logic free_ready_o,
    input logic [PoolAddrWidth-1:0] free_base_i,
    input logic [UnitsWidth-1:0] free_units_i,
    input logic free_keep_i,
    output logic hold_ready_o,
    input logic limbo_pending_i,
    output gbl_mnt_req_t mnt_req_o,
    output logic mnt_lock_o,
    input logic mnt_gnt_i,
    input gbl_mnt_rsp_t mnt_rsp_i,
    output logic perr_valid_o,
    output logic [MntAddrWidth-1:0] perr_addr_o,
    input logic perr_ack_i,
    output gbl_pool_stat_t stat_o
);

  localparam bit IsResult = (Pool == PoolResult);
  localparam int unsigned UnitBits = $clog2(Units);
  localparam int unsigned LinkWidth = gbl_alloc_link_width(Units);
  localparam bit Pair = gbl_alloc_pair(Pool, Units);
  localparam int unsigned MinOrder = Pair ? 1 : 0;
  localparam int unsigned Usable = Units - (1 << MinOrder);
  localparam int unsigned TopOrder = $clog2(Usable + 1) - 1;
  localparam int unsigned LargestOrder = gbl_alloc_largest_order(Pool, Units);
  localparam int unsigned StepWidth = 2;
  localparam int unsigned ZoneBits = gbl_alloc_zone_bits(Pool, Units);
  localparam int unsigned Zones = 1 << ZoneBits;
  localparam int unsigned ZoneIdxWidth = (ZoneBits > 0) ? ZoneBits : 1;
  localparam int unsigned ZoneStart1 = gbl_alloc_zone_start(Pool, Units, 1);
  localparam int unsigned ZoneStart2 = gbl_alloc_zone_start(Pool, Units, 2);
  localparam int unsigned ZoneStart3 = gbl_alloc_zone_start(Pool, Units, 3);
  localparam int unsigned FirstBuildOrder = $clog2(ZoneStart1 + 1) - 1;

  typedef logic [MntDataWidth-1:0] word_t;
  typedef logic [UnitBits-1:0] unit_t;
  typedef logic [OrderWidth-1:0] order_t;
  typedef logic [LinkWidth-1:0] link_t;
  typedef logic [ZoneIdxWidth-1:0] zone_t;
  typedef logic [Zones-1:0][UnitBits-1:0] lists_t;
  typedef gbl_alloc_stat_step_t stat_step_t;

  localparam link_t NullLink = '1;

  // Free records must fit the pool's units, and the links name every unit
  if (Units < 4 || Units > 2 ** PoolAddrWidth) begin : g_units_check
    $error("pool %0d holds %0d units, outside 4 to %0d", Pool, Units, 2 ** PoolAddrWidth);
  end
  if (IsResult && (Zones != 1)) begin : g_reserve_zone_check
    $error("pool %0d keeps a reserve across zones", Pool);
  end
  if (Pair && ((InternalBits + LeafWidth < OrderWidth + 2 * (LinkWidth - 1)) || (Units % 2 != 0)))
      begin : g_node_record_check
    $error(
        "node pool %0d of %0d units: its free record fits neither one nor two units", Pool, Units
    );
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic unit_t order_mask(input order_t order);
    return unit_t'((UnitBits + 1)'(1) << order) - unit_t'(1);
  endfunction

  function automatic logic [MntAddrWidth-1:0] row_of(input unit_t unit);
    return IsResult ? MntAddrWidth'(unit) : MntAddrWidth'(unit >> 1);
  endfunction

  // Zone bounds are elaboration constants, so a zone is three compares
  function automatic zone_t zone_of(input logic [UnitBits:0] unit);
    logic [1:0] zone;
    zone = 2'(unit >= (UnitBits + 1)'(ZoneStart1)) + 2'(unit >= (UnitBits + 1)'(ZoneStart2));
    return (ZoneBits == 0) ? '0 : zone_t'(zone + 2'(unit >= (UnitBits + 1)'(ZoneStart3)));
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  gbl_alloc_seq_e                      state_q;
  gbl_alloc_seq_e                      state_d;
  logic                                built_q;
  logic                                built_d;
  lists_t                              list_valid;
  logic             [    UnitBits-1:0] list_single;
  lists_t                              op_list;
  lists_t                              split_list;
  logic                                list_head_we;
  logic                                list_count_we;
  logic                                list_valid_we;
  logic                                list_stray_we;
  logic                                split_list_we;
  unit_t                               list_head;
  unit_t                               list_count;
  logic                                list_listed;
  unit_t                               count_up;
  unit_t                               count_down;
  logic                                count_listed;
  unit_t                               op_base_q;
  unit_t                               op_base_d;
  order_t                              op_order_q;
  order_t                              op_order_d;
  order_t                              op_target_q;
  order_t                              op_target_d;
  order_t                              split_order_q;
  order_t                              split_order_d;
  logic                                split_clear_q;
  logic                                split_clear_d;
  logic             [   StepWidth-1:0] step_q;
  logic             [   StepWidth-1:0] step_d;
  logic             [             1:0] rd_issued_q;
  logic             [             1:0] rd_issued_d;
  logic                                keep_row_load;
  logic                                keep_row_read;
  unit_t                               prev_q;
  unit_t                               prev_d;
  logic                                next_valid_q;
  logic                                next_valid_d;
  unit_t                               next_q;
  unit_t                               next_d;
  logic                                lock_q;
  logic                                lock_d;
  logic                                prefer_free_q;
  logic                                prefer_free_d;

  logic             [    UnitsWidth:0] alloc_units;
  logic                                alloc_bad;
  logic                                rsp_grant;
  logic                                rsp_late_q;
  logic                                rsp_late_d;
  unit_t                               block_base;
  logic                                rsp_refuse;
  logic                                alloc_pad;
  unit_t                               pad_unit;

  logic                                free_valid;
  logic                                free_settled;
  logic                                free_take;
  unit_t                               free_base;
  order_t                              free_order;
  logic             [    UnitsWidth:0] free_return_units;

  logic                                tail_q;
  logic                                tail_d;
  logic                                tail_take;
  logic                                tail_left;
  unit_t                               tail_base;
  order_t                              tail_order;

  logic                                perr_valid;
  logic                                perr_raise;
  logic             [MntAddrWidth-1:0] perr_row;
  stat_step_t                          stat_step_d;
  stat_step_t                          stat_step_idle;

  // ---------------------------------------------------------------------------
  // Operation values
  // ---------------------------------------------------------------------------

  unit_t                               order_bit;
  unit_t                               buddy;
  logic                                buddy_out;
  unit_t                               merge_first;
  unit_t                               merge_last;
  logic                                build_last;
  logic                                build_gap;
  unit_t                               build_base;
  order_t                              build_order;
  unit_t                               split_unit;
  order_t                              split_lowest;
  zone_t                               op_zone;
  zone_t                               op_zone_q;
  zone_t                               op_zone_d;
  zone_t                               search_zone;
  unit_t                               head_of_order;
  logic                                list_of_order;
  unit_t                               count_of_order;
  logic                                stray_of_order;
  unit_t                               search_head;
  logic                                tail_listed;
  unit_t                               op_count_q;
  logic                                op_listed_q;
  logic                                rd_done;
  logic                                check_go;
  logic                                check_settled;
  logic                                search_found;
  order_t                              alloc_order;
  order_t                              search_order;
  logic                                alloc_live;
  logic                                reserve_short;
  logic                                whole_take;
  logic                                alloc_reserve;
  logic                                alloc_held;

  // Hold, and the reserve block while it is out
  logic                                hold_valid_q;
  unit_t                               hold_base_q;
  logic             [    UnitsWidth:0] hold_units_q;
  logic                                hold_fill;
  logic                                hold_free;
  logic                                held_go;
  logic                                held_fits;
  unit_t                               held_skip;
  logic             [    UnitsWidth:0] held_rest_units;
  logic                                whole_q;
  logic                                whole_d;
  logic                                reserve_out_q;
  unit_t                               reserve_base_q;
  logic                                reserve_grant;
  logic                                reserve_back;
  logic                                slot_free_valid;


  // ---------------------------------------------------------------------------
  // Table requests and record checks
  // ---------------------------------------------------------------------------

  gbl_mnt_req_t                        req;
  logic                                req_lock;
  logic                                req_last;
  logic                                req_grant;
  logic                                req_we;
  unit_t                               first_prev;
  link_t                               first_next;
  gbl_alloc_check_t                    check;

  gbl_node_alloc_port #(
      .Pool (Pool),
      .Units(Units)
  ) u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .state_i         (state_q),
      .state_next_i    (state_d),
      .step_i          (step_q),
      .op_base_i       (op_base_q),
      .op_order_i      (op_order_q),
      .op_target_i     (op_target_q),
      .op_mask_i       (order_mask(op_order_q)),
      .buddy_i         (buddy),
      .split_unit_i    (split_unit),
      .split_order_i   (split_order_q),
      .split_clear_i   (split_clear_q),
      .pad_unit_i      (pad_unit),
      .prev_i          (prev_q),
      .next_valid_i    (next_valid_q),
      .next_i          (next_q),
      .head_i          (head_of_order),
      .list_i          (list_of_order),
      .listed_i        (op_listed_q),
      .stray_i         (stray_of_order),
      .count_i         (op_count_q),
      .keep_row_load_i (keep_row_load),
      .keep_row_read_i (keep_row_read),
      .build_gap_i     (build_gap),
      .mnt_rsp_i       (mnt_rsp_i),
      .rd_issued_i     (rd_issued_q),
      .rd_issued_next_i(rd_issued_d),
      .rd_done_o       (rd_done),
      .check_settled_o (check_settled),
      .mnt_req_o       (req),
      .req_lock_o      (req_lock),
      .req_last_o      (req_last),
      .first_prev_o    (first_prev),
      .first_next_o    (first_next),
      .check_o         (check)
  );

  assign req_we    = req.we;
  assign req_grant = req.valid && mnt_gnt_i;
  assign mnt_req_o = req;

  // Held from a locked read until the write that ends the operation is granted
  assign mnt_lock_o = lock_q || (req.valid && !req.we && req_lock);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  // Entry into a free step at the current block and order
  function automatic gbl_alloc_seq_e free_step_state(input logic off_end, input logic listed);
    if (!off_end) return SeqBuddyRead;
    return listed ? SeqInsertRead : SeqInsertWrite;
  endfunction

  // Counter step when the sequencer takes none: only the free slot may count
  assign stat_step_idle = '{
          kind: StatHold,
          order: op_order_q,
          blocks: PoolAddrWidth'(1),
          granted: 1'b0,
          grant_units: alloc_units,
          returned: (slot_free_valid && free_ready_o) || held_go,
          return_units: free_return_units
      };

  always_comb begin
    state_d       = state_q;
    built_d       = built_q;
    list_head_we  = 1'b0;
    list_count_we = 1'b0;
    list_valid_we = 1'b0;
    split_list_we = 1'b0;
    list_head     = op_base_q;
    list_count    = count_up;
    list_listed   = 1'b1;
    op_base_d     = op_base_q;
    op_zone_d     = op_zone;
    op_order_d    = op_order_q;
    op_target_d   = op_target_q;
    split_order_d = split_order_q;
    split_clear_d = split_clear_q;
    step_d        = step_q;
    rd_issued_d   = rd_issued_q;
    keep_row_load = 1'b0;
    keep_row_read = 1'b0;
    prev_d        = prev_q;
    next_valid_d  = next_valid_q;
    next_d        = next_q;
    lock_d        = lock_q;
    prefer_free_d = prefer_free_q;
    rsp_grant     = 1'b0;
    rsp_late_d    = rsp_late_q;
    rsp_refuse    = 1'b0;
    whole_d       = whole_q;
    reserve_grant = 1'b0;
    stat_step_d   = stat_step_idle;
    free_take     = 1'b0;
    tail_d        = tail_q;
    tail_take     = 1'b0;
    perr_raise    = 1'b0;
    perr_row      = '0;

    if (req_grant) begin
      step_d = step_q + StepWidth'(1);
      if (!req_we) rd_issued_d = rd_issued_q + 2'd1;
      if (!req_we && req_lock) lock_d = 1'b1;
    end

    unique case (state_q)
      SeqBuild: begin
        if (req_grant && req_last) begin
          list_head_we     = 1'b1;
          list_count_we    = 1'b1;
          list_valid_we    = 1'b1;
          stat_step_d.kind = StatFreeUp;
          step_d           = '0;
          op_base_d        = build_base;
          op_zone_d        = zone_of((UnitBits + 1)'(build_base));
          op_order_d       = build_order;
          if (build_last) begin
            built_d = 1'b1;
            state_d = SeqIdle;
          end
        end
      end

      SeqIdle: begin
        step_d      = '0;
        rd_issued_d = '0;
        if (held_go) begin
          // The held block's rest goes into the free slot in this clock
          rsp_grant  = held_fits;
          rsp_refuse = !held_fits;
        end else if (alloc_live && !alloc_held && alloc_bad) begin
          rsp_refuse = 1'b1;
        end else if (alloc_live && !alloc_held && search_found && !reserve_short
            && !(whole_take && reserve_out_q) && !(free_valid && prefer_free_q)) begin
          op_base_d     = search_head;
          op_zone_d     = search_zone;
          op_order_d    = search_order;
          op_target_d   = whole_take ? search_order : alloc_order;
          whole_d       = whole_take;
          prefer_free_d = 1'b1;
          state_d       = SeqPopRead;
        end else if (free_valid && free_settled) begin
          free_take     = 1'b1;
          op_base_d     = free_base;
          op_zone_d     = zone_of((UnitBits + 1)'(free_base));
          op_order_d    = free_order;
          keep_row_load = 1'b1;
          prefer_free_d = 1'b0;
          state_d       = SeqFreeStep;
        end else if (alloc_live && !alloc_held && !free_valid && (!search_found || reserve_short)
            && !limbo_pending_i && !(alloc_reserve && reserve_out_q)) begin
          rsp_refuse = 1'b1;
        end
      end

      SeqPopRead: begin
        if (req_grant) state_d = SeqPopCheck;
      end

      SeqPopCheck: begin
        list_head   = unit_t'(first_next);
        list_count  = check.pop_ok ? count_down : '0;
        list_listed = check.pop_ok && (first_next != NullLink);
        if (check_go) begin
          step_d        = '0;
          list_count_we = 1'b1;
          list_valid_we = 1'b1;
          if (check.pop_ok) begin
            list_head_we = 1'b1;
            stat_step_d.kind = StatFreeDown;
            split_order_d = op_order_q - order_t'(1);
            split_clear_d = op_order_q <= split_lowest;
            state_d = SeqSplit;
          end else begin
            stat_step_d.kind = StatLeak;
            stat_step_d.blocks = PoolAddrWidth'(op_count_q);
            perr_raise = 1'b1;
            perr_row = row_of(op_base_q);
            lock_d = 1'b0;
            whole_d = 1'b0;
            state_d = SeqIdle;
          end
        end
      end

      // Upper halves go onto the split list, and at the end of a split to
      // order 0 the block's own upper half goes onto the order-0 list
      SeqSplit: begin
        list_head  = split_clear_q ? (op_base_q | unit_t'(1)) : split_unit;
        list_count = unit_t'(1);
        if (req_grant && req_last) begin
          step_d = '0;
          if (!split_clear_q) begin
            split_list_we     = 1'b1;
            stat_step_d.kind  = StatFreeUp;
            stat_step_d.order = split_order_q;
            if (split_order_q == split_lowest) split_clear_d = 1'b1;
            else split_order_d = split_order_q - order_t'(1);
          end else begin
            if (!IsResult && !Pair && (op_target_q == '0) && (op_order_q != '0)) begin
              split_list_we     = 1'b1;
              stat_step_d.kind  = StatFreeUp;
              stat_step_d.order = '0;
            end
            stat_step_d.granted = 1'b1;
            lock_d              = 1'b0;
            tail_d              = !whole_q && (32'(alloc_units) != (32'(1) << op_target_q));
            if (whole_q) begin
              stat_step_d.grant_units = (UnitsWidth + 1)'(1) << op_target_q;
              reserve_grant           = 1'b1;
              whole_d                 = 1'b0;
            end
            rsp_late_d = (!IsResult && !Pair && tail_d && alloc_units[0]) || alloc_pad;
            rsp_grant  = !rsp_late_d;
            state_d    = tail_d ? SeqTailStep : (alloc_pad ? SeqPadWrite : SeqIdle);
          end
        end
      end

      SeqFreeStep: begin
        step_d      = '0;
        rd_issued_d = '0;
        state_d     = free_step_state(buddy_out, list_of_order);
        if (buddy_out && !list_of_order) begin
          next_valid_d = 1'b0;
          step_d       = 2'd1;
        end
      end

      SeqBuddyRead: begin
        if (req_grant && req_last) state_d = SeqBuddyCheck;
      end

      // The buddy at the head leaves the list here, and the count follows in
      // the unlink write. A damaged head drops the list.
      SeqBuddyCheck: begin
        list_head   = unit_t'(first_next);
        list_count  = '0;
        list_listed = check.buddy_links_ok && (first_next != NullLink);
        if (check_go) begin
          step_d        = '0;
          rd_issued_d   = '0;
          keep_row_read = 1'b1;
          keep_row_load = 1'b1;
          if (!check.buddy_member) begin
            // Live or unreadable buddy: the block goes on its own list
            if (check.buddy_perr_first || check.buddy_perr_second) begin
              perr_raise = 1'b1;
              perr_row = check.buddy_perr_first ? row_of(buddy) : row_of(buddy) + MntAddrWidth'(1);
            end
            state_d = op_listed_q ? SeqInsertRead : SeqInsertWrite;
            if (!op_listed_q) begin
              next_valid_d = 1'b0;
              step_d       = 2'd1;
            end
          end else if (check.buddy_links_ok && op_listed_q && check.head_is_buddy) begin
            list_head_we  = 1'b1;
            list_valid_we = 1'b1;
            step_d        = 2'd2;
            state_d       = SeqUnlinkWrite;
          end else if (check.buddy_links_ok && check.buddy_shape_ok) begin
            prev_d       = first_prev;
            next_valid_d = first_next != NullLink;
            next_d       = unit_t'(first_next);
            state_d      = SeqUnlinkRead;
          end else if (check.head_is_buddy) begin
            // The head comes from the flops, so its bad links mean the list itself is damaged
            list_count_we = 1'b1;
            list_valid_we = 1'b1;
            stat_step_d.kind = StatLeak;
            stat_step_d.blocks = PoolAddrWidth'(op_count_q);
            perr_raise = 1'b1;
            perr_row = row_of(buddy);
            next_valid_d = 1'b0;
            step_d = 2'd1;
            state_d = SeqInsertWrite;
          end else begin
            // A buddy that does not fit the list may be left from an abandoned
            // one. We leave it and its list alone and free the block by itself.
            state_d = SeqInsertRead;
          end
        end
      end

      SeqUnlinkRead: begin
        if (req_grant && req_last) state_d = SeqUnlinkCheck;
      end

      SeqUnlinkCheck: begin
        if (check_go) begin
          step_d = '0;
          if (check.prev_record_ok && check.next_record_ok) begin
            state_d = SeqUnlinkWrite;
          end else begin
            // A bad neighbour may belong to a list abandoned earlier, where
            // dropping the current list again would leak healthy blocks. Nothing
            // is written around the buddy, and the block goes on its list alone.
            if (check.prev_perr || check.next_perr) begin
              perr_raise = 1'b1;
              perr_row   = check.prev_perr ? row_of(prev_q) : row_of(next_q);
            end
            rd_issued_d = '0;
            state_d     = SeqInsertRead;
          end
        end
      end

      // Neighbours skip the buddy, then the buddy's record is cleared. A record
      // left behind could sit inside a live block of an exact size, where a
      // later free would read it as a buddy.
      SeqUnlinkWrite: begin
        if (req_grant && (step_q == '0) && !next_valid_q) step_d = 2'd2;
        list_count = count_down;
        if (req_grant && req_last) begin
          list_count_we = 1'b1;
          stat_step_d.kind = StatFreeDown;
          op_base_d = op_base_q & ~order_bit;
          op_order_d = op_order_q + order_t'(1);
          lock_d = 1'b0;
          state_d = SeqFreeStep;
        end
      end

      SeqInsertRead: begin
        if (req_grant) begin
          next_valid_d = 1'b1;
          next_d       = head_of_order;
          state_d      = SeqInsertCheck;
        end
      end

      SeqInsertCheck: begin
        list_count  = '0;
        list_listed = 1'b0;
        if (check_go) begin
          if (check.head_record_ok) begin
            step_d = '0;
          end else begin
            list_count_we = 1'b1;
            list_valid_we = 1'b1;
            stat_step_d.kind = StatLeak;
            stat_step_d.blocks = PoolAddrWidth'(op_count_q);
            perr_raise = 1'b1;
            perr_row = row_of(next_q);
            next_valid_d = 1'b0;
            step_d = 2'd1;
          end
          state_d = SeqInsertWrite;
        end
      end

      SeqInsertWrite: begin
        if (req_grant && req_last) begin
          list_head_we     = 1'b1;
          list_count_we    = 1'b1;
          list_valid_we    = 1'b1;
          stat_step_d.kind = StatFreeUp;
          lock_d           = 1'b0;
          rsp_grant        = rsp_late_q;
          rsp_late_d       = 1'b0;
          tail_d           = tail_q && tail_left;
          state_d          = tail_d ? SeqTailStep : SeqIdle;
        end
      end

      // Next tail piece. Its buddy is handed out, so it goes straight onto its
      // list. An order-0 node piece shares its row with the block's last unit,
      // which may hold anything until the engine writes it, so that half is
      // written as zero, before the response, while the allocator still owns it.
      SeqTailStep: begin
        step_d        = '0;
        rd_issued_d   = '0;
        tail_take     = 1'b1;
        keep_row_load = 1'b1;
        op_base_d     = tail_base;
        op_order_d    = tail_order;
        if (tail_listed) begin
          state_d = SeqInsertRead;
        end else begin
          next_valid_d = 1'b0;
          step_d       = 2'd1;
          state_d      = SeqInsertWrite;
        end
      end

      SeqPadWrite: begin
        if (req_grant) begin
          rsp_grant  = rsp_late_q;
          rsp_late_d = 1'b0;
          state_d    = SeqIdle;
        end
      end

      default: state_d = SeqIdle;
    endcase
  end

  // Current block, its buddy and their lists
  assign order_bit = order_mask(op_order_q) + unit_t'(1);
  assign buddy = op_base_q ^ order_bit;
  assign merge_first = op_base_q & ~order_bit;
  assign merge_last = op_base_q | order_bit | order_mask(op_order_q);
  // A buddy past the end of the pool is never free, and a merge never takes
  // a block into another zone, so every free block lies in one zone and its
  // buddy is on its own zone's lists. Both are decided by address alone.
  assign buddy_out = ((UnitBits + 1)'(buddy | order_mask(
      op_order_q
  )) >= (UnitBits + 1)'(Usable)) || (zone_of(
      (UnitBits + 1)'(merge_first)
  ) != zone_of(
      (UnitBits + 1)'(merge_last)
  ));
  assign split_unit = op_base_q | (order_mask(split_order_q) + unit_t'(1));
  assign split_lowest = (!IsResult && !Pair && (op_target_q == '0)) ? order_t'(1) : op_target_q;
  assign op_zone = op_zone_q;
  assign check_go = rd_done && check_settled && !perr_valid;

  // Initial lists, built block by block
  gbl_node_alloc_build #(
      .UnitBits  (UnitBits),
      .Usable    (Usable),
      .ZoneStart1(ZoneStart1),
      .ZoneStart2(ZoneStart2),
      .ZoneStart3(ZoneStart3)
  ) u_build (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .build_i     (state_q == SeqBuild),
      .written_i   (req_grant && req_last),
      .base_i      (op_base_q),
      .order_i     (op_order_q),
      .next_base_o (build_base),
      .next_order_o(build_order),
      .last_o      (build_last),
      .gap_o       (build_gap)
  );

  // Result records keep their links in the forwarding fields
  if (IsResult && LinkWidth > FwdWidth) begin : g_result_record_check
    $error(
        "result pool of %0d words: its free record holds links of at most %0d bits", Units, FwdWidth
    );
  end

  // The slot takes the block's tail while the clear waits for its grant. The
  // values it uses hold still there, and the tail flops then stay off the
  // path from the table grant.
  logic tail_load;

  assign tail_load = (state_q == SeqSplit) && split_clear_q;

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SeqBuild;
      built_q       <= 1'b0;
      op_base_q     <= '0;
      op_zone_q     <= '0;
      op_order_q    <= order_t'(FirstBuildOrder);
      op_target_q   <= '0;
      split_order_q <= order_t'(TopOrder);
      split_clear_q <= 1'b0;
      step_q        <= '0;
      rd_issued_q   <= '0;
      prev_q        <= '0;
      next_valid_q  <= 1'b0;
      next_q        <= '0;
      lock_q        <= 1'b0;
      prefer_free_q <= 1'b0;
      tail_q        <= 1'b0;
      rsp_late_q    <= 1'b0;
    end else begin
      state_q       <= state_d;
      built_q       <= built_d;
      op_base_q     <= op_base_d;
      op_zone_q     <= op_zone_d;
      op_order_q    <= op_order_d;
      op_target_q   <= op_target_d;
      split_order_q <= split_order_d;
      split_clear_q <= split_clear_d;
      step_q        <= step_d;
      rd_issued_q   <= rd_issued_d;
      prev_q        <= prev_d;
      next_valid_q  <= next_valid_d;
      next_q        <= next_d;
      lock_q        <= lock_d;
      prefer_free_q <= prefer_free_d;
      tail_q        <= tail_d;
      rsp_late_q    <= rsp_late_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Hold and reserve block
  // ---------------------------------------------------------------------------

  // A held request waits in the idle state until the hold is filled and the
  // free slot is empty, and keeps the slot closed to other frees meanwhile.
  // Asked for more than the hold, it is refused and the whole hold is freed.
  assign held_go = (state_q == SeqIdle) && alloc_live && alloc_held && hold_valid_q && !free_valid;
  assign hold_free = alloc_live && alloc_held && hold_valid_q;
  assign held_fits = !alloc_bad && (alloc_units <= hold_units_q);
  assign held_skip = held_fits ? unit_t'(alloc_units) : '0;
  assign held_rest_units = held_fits ? hold_units_q - alloc_units : hold_units_q;

  assign hold_ready_o = built_q && !hold_valid_q;
  assign hold_fill = free_valid_i && free_keep_i && hold_ready_o;
  assign slot_free_valid = free_valid_i && !free_keep_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_base_q  <= '0;
      hold_units_q <= '0;
    end else if (hold_fill) begin
      hold_valid_q <= 1'b1;
      hold_base_q  <= unit_t'(free_base_i);
      hold_units_q <= gbl_alloc_round(Pair, (UnitsWidth + 1)'(free_units_i));
    end else if (held_go) begin
      hold_valid_q <= 1'b0;
    end
  end

  // The reserve block is out from its whole grant until a free of its base
  // reaches the free slot, which then frees it whole
  assign reserve_back = reserve_out_q && (unit_t'(free_base_i) == reserve_base_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q        <= 1'b0;
      reserve_out_q  <= 1'b0;
      reserve_base_q <= '0;
    end else begin
      whole_q <= whole_d;
      if (reserve_grant) begin
        reserve_out_q  <= 1'b1;
        reserve_base_q <= op_base_q;
      end else if (slot_free_valid && free_ready_o && reserve_back) begin
        reserve_out_q <= 1'b0;
      end
    end
  end

  // Count and valid flag of the current list, a clock behind their flops.
  // Every use in a list update comes at least a clock after the list was
  // chosen and after its last update, so the registers hold the flops' values
  // there, and the update decode starts from a flop instead of a read across
  // all lists. An insert write goes by next_valid_q, which is set exactly when
  // the list was found valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_count_q  <= '0;
      op_listed_q <= 1'b0;
    end else begin
      op_count_q  <= count_of_order;
      op_listed_q <= list_of_order;
    end
  end

  // List count steps, one of each for every state. The build goes by the
  // registered flag, and an insert by next_valid_q, which is set exactly when
  // the list was found valid.
  assign count_listed = (state_q == SeqBuild) ? op_listed_q : next_valid_q;
  assign count_up = count_listed ? op_count_q + unit_t'(1) : unit_t'(1);
  assign count_down = (op_count_q == '0) ? '0 : op_count_q - unit_t'(1);
  assign list_stray_we = stat_step_d.kind == StatLeak;

  gbl_node_alloc_lists #(
      .Pool           (Pool),
      .Units          (Units),
      .OpOrderReset   (FirstBuildOrder),
      .SplitOrderReset(TopOrder)
  ) u_lists (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .op_zone_next_i    (op_zone_d),
      .op_order_next_i   (op_order_d),
      .split_order_next_i(split_order_d),
      .split_clear_next_i(split_clear_d),
      .op_head_we_i      (list_head_we),
      .op_count_we_i     (list_count_we),
      .op_valid_we_i     (list_valid_we),
      .op_stray_we_i     (list_stray_we),
      .split_we_i        (split_list_we),
      .head_i            (list_head),
      .count_i           (list_count),
      .valid_i           (list_listed),
      .op_list_o         (op_list),
      .split_list_o      (split_list),
      .op_head_o         (head_of_order),
      .op_count_o        (count_of_order),
      .op_listed_o       (list_of_order),
      .op_stray_o        (stray_of_order),
      .search_zone_i     (search_zone),
      .search_order_i    (search_order),
      .search_head_o     (search_head),
      .tail_zone_i       (op_zone),
      .tail_order_i      (tail_order),
      .tail_listed_o     (tail_listed),
      .list_valid_o      (list_valid),
      .list_single_o     (list_single)
  );

  gbl_node_alloc_slot #(
      .UnitBits    (UnitBits),
      .Zones       (Zones),
      .Pair        (Pair),
      .LargestOrder(LargestOrder),
      .Reserve     (IsResult),
      .Halves      (!IsResult && !Pair)
  ) u_slot (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .built_i            (built_q),
      .list_valid_i       (list_valid),
      .list_single_i      (list_single),
      .search_found_o     (search_found),
      .search_order_o     (search_order),
      .search_zone_o      (search_zone),
      .reserve_short_o    (reserve_short),
      .whole_take_o       (whole_take),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_ready_o      (alloc_ready_o),
      .alloc_units_i      (alloc_units_i),
      .alloc_reserve_i    (alloc_reserve_i),
      .alloc_held_i       (alloc_held_i),
      .rsp_ack_i          (rsp_ack_i),
      .alloc_live_o       (alloc_live),
      .alloc_reserve_o    (alloc_reserve),
      .alloc_held_o       (alloc_held),
      .rsp_grant_i        (rsp_grant),
      .rsp_refuse_i       (rsp_refuse),
      .rsp_base_i         (held_go ? hold_base_q : (rsp_late_q ? block_base : op_base_q)),
      .rsp_whole_i        (whole_q),
      .block_base_o       (block_base),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_o              (rsp_o),
      .alloc_units_o      (alloc_units),
      .alloc_order_o      (alloc_order),
      .alloc_bad_o        (alloc_bad),
      .alloc_pad_o        (alloc_pad),
      .pad_unit_o         (pad_unit),
      .free_valid_i       (slot_free_valid),
      .free_ready_o       (free_ready_o),
      .free_base_i        (free_base_i),
      .free_units_i       (free_units_i),
      .free_whole_i       (reserve_back),
      .free_hold_i        (hold_free),
      .held_load_i        (held_go),
      .held_base_i        (hold_base_q),
      .held_skip_i        (held_skip),
      .held_units_i       (held_rest_units),
      .free_return_units_o(free_return_units),
      .free_piece_valid_o (free_valid),
      .free_piece_ready_o (free_settled),
      .free_piece_base_o  (free_base),
      .free_piece_order_o (free_order),
      .free_take_i        (free_take),
      .tail_load_i        (tail_load),
      .tail_base_i        (op_base_q),
      .tail_left_o        (tail_left),
      .tail_piece_base_o  (tail_base),
      .tail_piece_order_o (tail_order),
      .tail_take_i        (tail_take)
  );


  assign built_o = built_q;

  // ---------------------------------------------------------------------------
  // Usage counters and bad record report
  // ---------------------------------------------------------------------------

  gbl_node_alloc_report u_report (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stat_step_i (stat_step_d),
      .stat_o      (stat_o),
      .perr_raise_i(perr_raise),
      .perr_row_i  (perr_row),
      .perr_valid_o(perr_valid),
      .perr_addr_o (perr_addr_o),
      .perr_ack_i  (perr_ack_i)
  );

  assign perr_valid_o = perr_valid;

endmodule
