// Table side of one node allocator pool: requests, read returns and record checks
//
// The pool's sequencer gives its state and operation registers, and we form
// the table request for that state, keep the words read back in issue order
// and check the records they hold.
// Node records sit in one half row in leaf form, or in a whole row where a
// half row is too narrow; result records fill a word (and a second word for
// order 1 and up), as described in gbl_node_alloc.
module gbl_node_alloc_port
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
  import gbl_node_alloc_pkg::*;
#(
    parameter  int unsigned Pool      = 0,
    parameter  int unsigned Units     = gbl_pool_units(Pool),
    localparam int unsigned UnitBits  = $clog2(Units),
    localparam int unsigned LinkWidth = gbl_alloc_link_width(Units),
    localparam int unsigned StepWidth = 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              init_done_i,
    input  gbl_alloc_seq_e                    state_i,
    input  gbl_alloc_seq_e                    state_next_i,
    input  logic             [ StepWidth-1:0] step_i,
    input  logic             [  UnitBits-1:0] op_base_i,
    input  logic             [OrderWidth-1:0] op_order_i,
    input  logic             [OrderWidth-1:0] op_target_i,
    input  logic             [  UnitBits-1:0] op_mask_i,
    input  logic             [  UnitBits-1:0] buddy_i,
    input  logic             [  UnitBits-1:0] split_unit_i,
    input  logic             [OrderWidth-1:0] split_order_i,
    input  logic                              split_clear_i,
    input  logic             [  UnitBits-1:0] pad_unit_i,
    input  logic             [  UnitBits-1:0] prev_i,
    input  logic                              next_valid_i,
    input  logic             [  UnitBits-1:0] next_i,
    input  logic             [  UnitBits-1:0] head_i,
    input  logic                              list_i,
    input  logic                              listed_i,
    input  logic                              stray_i,
    input  logic             [  UnitBits-1:0] count_i,
    input  logic                              keep_row_load_i,
    input  logic                              keep_row_read_i,
    input  logic                              build_gap_i,
    input  gbl_mnt_rsp_t                      mnt_rsp_i,
    input  logic             [           1:0] rd_issued_i,
    input  logic             [           1:0] rd_issued_next_i,
    output logic                              rd_done_o,
    output logic                              check_settled_o,
    output gbl_mnt_req_t                      mnt_req_o,
    output logic                              req_lock_o,
    output logic                              req_last_o,
    output logic             [  UnitBits-1:0] first_prev_o,
    output logic             [ LinkWidth-1:0] first_next_o,
    output gbl_alloc_check_t                  check_o
);

  localparam bit IsResult = (Pool == PoolResult);
  localparam bit Pair = gbl_alloc_pair(Pool, Units);
  localparam int unsigned MinOrder = Pair ? 1 : 0;
  localparam int unsigned Usable = Units - (1 << MinOrder);

  // Node free record: the tag in the result base bits of the first half, and
  // the order and links in its internal bitmap, or across the internal bitmap
  // and the second half where the record takes the row. A two-unit record
  // keeps its links without their low bit, which is 0 for every block there.
  localparam int unsigned StoredLinkWidth = LinkWidth - MinOrder;
  localparam int unsigned NodePrevLsb = OrderWidth;
  localparam int unsigned NodeNextLsb = NodePrevLsb + StoredLinkWidth;
  localparam int unsigned FieldsWidth = NodeNextLsb + StoredLinkWidth;
  localparam int unsigned PayloadWidth = (FieldsWidth > InternalBits + LeafWidth) ? FieldsWidth :
      InternalBits + LeafWidth;

  // Result free record: entry 0 holds the tag and prev, entry 1 the order-0 flag and next
  localparam int unsigned ResultTagBit = ResultEntryWidth - 1;
  localparam int unsigned ResultNextLsb = ResultEntryWidth;
  localparam int unsigned ResultOrderZeroBit = 2 * ResultEntryWidth - 1;

  typedef logic [MntDataWidth-1:0] word_t;
  typedef logic [UnitBits-1:0] unit_t;
  typedef logic [OrderWidth-1:0] order_t;
  typedef logic [LinkWidth-1:0] link_t;

  typedef logic [PayloadWidth-1:0] payload_t;
  typedef logic [StoredLinkWidth-1:0] stored_link_t;

  localparam link_t NullLink = '1;

  // ---------------------------------------------------------------------------
  // Record helpers
  // ---------------------------------------------------------------------------

  // The helpers take whole maintenance words and units, and each pool kind
  // reads only its own bits of them.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic link_t link_of(input logic valid, input unit_t unit);
    return valid ? link_t'(unit) : NullLink;
  endfunction

  // A block of the operation's order at the link is in the pool, aligned and
  // clear of the reserved units at its end
  function automatic logic block_ok(input link_t link, input unit_t mask);
    unit_t unit;
    unit = unit_t'(link);
    return ((LinkWidth + 1)'(link) < (LinkWidth + 1)'(Units)) && ((unit & mask) == '0)
        && ((UnitBits + 1)'(unit | mask) < (UnitBits + 1)'(Usable));
  endfunction

  function automatic logic link_ok(input link_t link, input unit_t mask);
    return (link == NullLink) || block_ok(link, mask);
  endfunction

  function automatic logic [MntAddrWidth-1:0] row_of(input unit_t unit);
    return IsResult ? MntAddrWidth'(unit) : MntAddrWidth'(unit >> 1);
  endfunction

  function automatic word_t record_of(input word_t data, input unit_t unit);
    if (IsResult) return data;
    if (Pair) return word_t'(data[RowWidth-1:0]);
    return unit[0] ? word_t'(data[HalfWidth+:HalfWidth]) : word_t'(data[0+:HalfWidth]);
  endfunction

  function automatic logic word_parity_ok(input word_t data);
    return IsResult ? !(^data[ResultWordWidth-1:0]) : !(^data[RowWidth-1:0]);
  endfunction

  function automatic logic record_parity_ok(input word_t record);
    if (IsResult) return !(^record[ResultWordWidth-1:0]);
    if (Pair) return !(^record[HalfWidth-1:0]) && !(^record[HalfWidth+:HalfWidth]);
    return !(^record[HalfWidth-1:0]);
  endfunction

  function automatic payload_t payload_of(input word_t record);
    payload_t payload;
    payload = '0;
    payload[0+:InternalBits] = record[ResultPtrWidth+:InternalBits];
    if (Pair) payload[InternalBits+:LeafWidth] = record[HalfWidth+:LeafWidth];
    return payload;
  endfunction

  function automatic word_t with_payload(input word_t record, input payload_t payload);
    word_t changed;
    changed = record;
    changed[ResultPtrWidth+:InternalBits] = payload[0+:InternalBits];
    if (Pair) changed[HalfWidth+:LeafWidth] = payload[InternalBits+:LeafWidth];
    return changed;
  endfunction

  function automatic link_t link_decode(input stored_link_t stored);
    if (Pair && (&stored)) return NullLink;
    return link_t'(link_t'(stored) << MinOrder);
  endfunction

  function automatic stored_link_t link_encode(input link_t link);
    return stored_link_t'(link >> MinOrder);
  endfunction

  function automatic logic record_tag(input word_t record);
    return IsResult ? record[ResultTagBit] : &record[ResultPtrWidth-1:0];
  endfunction

  // Result records of order 1 and up keep their order in the second word
  function automatic logic record_order_ok(input word_t record, input order_t order);
    payload_t payload;
    payload = payload_of(record);
    if (IsResult) return record[ResultOrderZeroBit] == (order == '0);
    return payload[0+:OrderWidth] == order;
  endfunction

  function automatic link_t record_prev(input word_t record);
    payload_t payload;
    payload = payload_of(record);
    if (IsResult) return link_t'(record[0+:FwdWidth]);
    return link_decode(payload[NodePrevLsb+:StoredLinkWidth]);
  endfunction

  function automatic link_t record_next(input word_t record);
    payload_t payload;
    payload = payload_of(record);
    if (IsResult) return link_t'(record[ResultNextLsb+:FwdWidth]);
    return link_decode(payload[NodeNextLsb+:StoredLinkWidth]);
  endfunction

  // Bits above the record cleared, parity on top
  function automatic word_t record_seal(input word_t record);
    word_t sealed;
    sealed = '0;
    if (IsResult) begin
      sealed[ResultWordWidth-2:0] = record[ResultWordWidth-2:0];
      sealed[ResultWordWidth-1]   = ^record[ResultWordWidth-2:0];
    end else begin
      sealed[HalfWidth-2:0] = record[HalfWidth-2:0];
      sealed[HalfWidth-1]   = ^record[HalfWidth-2:0];
      if (Pair) begin
        sealed[HalfWidth+:HalfWidth-1] = record[HalfWidth+:HalfWidth-1];
        sealed[RowWidth-1]             = ^record[HalfWidth+:HalfWidth-1];
      end
    end
    return sealed;
  endfunction

  function automatic word_t record_with_prev(input word_t record, input link_t link);
    word_t    changed;
    payload_t payload;
    changed = record;
    payload = payload_of(record);
    payload[NodePrevLsb+:StoredLinkWidth] = link_encode(link);
    if (IsResult) changed[0+:FwdWidth] = FwdWidth'(link);
    else changed = with_payload(record, payload);
    return record_seal(changed);
  endfunction

  function automatic word_t record_with_next(input word_t record, input link_t link);
    word_t    changed;
    payload_t payload;
    changed = record;
    payload = payload_of(record);
    payload[NodeNextLsb+:StoredLinkWidth] = link_encode(link);
    if (IsResult) changed[ResultNextLsb+:FwdWidth] = FwdWidth'(link);
    else changed = with_payload(record, payload);
    return record_seal(changed);
  endfunction

  // A new list head: prev is null
  function automatic word_t record_new(input order_t order, input link_t next);
    word_t    record;
    payload_t payload;
    record  = '0;
    payload = '0;
    if (IsResult) begin
      record[0+:FwdWidth]             = '1;
      record[ResultTagBit]            = 1'b1;
      record[ResultNextLsb+:FwdWidth] = FwdWidth'(next);
      record[ResultOrderZeroBit]      = (order == '0);
    end else begin
      payload[0+:OrderWidth]                = order;
      payload[NodePrevLsb+:StoredLinkWidth] = link_encode(NullLink);
      payload[NodeNextLsb+:StoredLinkWidth] = link_encode(next);
      record                                = with_payload(record, payload);
      record[ResultPtrWidth-1:0]            = '1;
    end
    return record_seal(record);
  endfunction

  // Second word of a result record of order 1 and up
  function automatic word_t record_second(input order_t order);
    word_t record;
    record                    = '0;
    record[0+:FwdWidth]       = FwdWidth'(order);
    record[ResultTagBit]      = 1'b1;
    record[ResultWordWidth-1] = ^record[ResultWordWidth-2:0];
    return record;
  endfunction

  function automatic logic second_ok(input word_t data, input order_t order);
    return !(^data[ResultWordWidth-1:0]) && data[ResultTagBit]
        && (data[0+:FwdWidth] == FwdWidth'(order));
  endfunction

  // Row to write for a record at a unit. An order-0 node block shares its row,
  // so the other half is kept as read; a larger block owns the row.
  function automatic word_t row_with(input word_t old_row, input unit_t unit, input order_t order,
                                     input word_t record);
    word_t row;
    if (IsResult) return record;
    if (Pair) return word_t'(record[RowWidth-1:0]);
    row = (order == '0) ? old_row : '0;
    if (unit[0]) row[HalfWidth+:HalfWidth] = record[HalfWidth-1:0];
    else row[0+:HalfWidth] = record[HalfWidth-1:0];
    return row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Read returns, in issue order
  // ---------------------------------------------------------------------------

  logic  [1:0] rd_count_q;
  word_t       rd_data_q  [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q   <= '0;
      rd_data_q[0] <= '0;
      rd_data_q[1] <= '0;
    end else if (mnt_rsp_i.rvalid) begin
      rd_count_q               <= rd_count_q + 2'd1;
      rd_data_q[rd_count_q[0]] <= mnt_rsp_i.rdata;
    end else if (rd_issued_next_i == '0) begin
      rd_count_q <= '0;
    end
  end

  assign rd_done_o = rd_count_q == rd_issued_i;

  // Set once the words of a check have been in for a clock in the same state,
  // so that the registered checks describe them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_settled_o <= 1'b0;
    end else begin
      check_settled_o <= rd_done_o && (state_next_i == state_i);
    end
  end

  // Row kept for an order-0 record write, as read with the buddy
  word_t keep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_row_q <= '0;
    end else if (keep_row_load_i) begin
      keep_row_q <= keep_row_read_i ? rd_data_q[0] : '0;
    end
  end

  // The request valid leaves from a flop, because the share's grant to the
  // engine waits on it. The initial build asks once the tables are clear.
  logic req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= (state_next_i inside {SeqPopRead, SeqSplit, SeqBuddyRead, SeqUnlinkRead,
          SeqUnlinkWrite, SeqInsertRead, SeqInsertWrite, SeqPadWrite})
          || ((state_next_i == SeqBuild) && init_done_i && !build_gap_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Record checks of the words read
  // ---------------------------------------------------------------------------

  logic  order_zero_node;
  word_t first_record;
  word_t second_record;
  logic  first_word_ok;
  logic  first_record_ok;
  logic  second_word_ok;
  link_t first_prev;
  link_t first_next;
  logic  buddy_free;
  logic  buddy_perr_first;
  logic  buddy_perr_second;
  logic  buddy_member;
  logic  buddy_links_ok;
  logic  buddy_shape_ok;
  logic  pop_ok;
  logic  prev_record_ok;
  logic  next_record_ok;
  logic  prev_perr;
  logic  next_perr;
  logic  head_record_ok;
  logic  off_head_member;
  logic  next_apart;
  logic  links_in_pool;
  unit_t check_unit;

  assign order_zero_node = !IsResult && !Pair && (op_order_i == '0);

  // The unit whose record the first word holds, by state
  always_comb begin
    unique case (state_i)
      SeqPopCheck:    check_unit = op_base_i;
      SeqUnlinkCheck: check_unit = prev_i;
      SeqInsertCheck: check_unit = next_i;
      default:        check_unit = buddy_i;
    endcase
  end

  assign first_record = record_of(rd_data_q[0], check_unit);
  assign second_record = record_of(rd_data_q[1], next_i);
  assign first_word_ok = word_parity_ok(rd_data_q[0]);
  assign second_word_ok = word_parity_ok(rd_data_q[1]);
  assign first_prev = record_prev(first_record);
  assign first_next = record_next(first_record);
  assign first_record_ok = first_word_ok && record_parity_ok(
      first_record
  ) && record_tag(
      first_record
  ) && record_order_ok(
      first_record, op_order_i
  );

  assign first_prev_o = unit_t'(first_prev);
  assign first_next_o = first_next;

  // Buddy: a word without the tag is live; a tagged word must have good parity
  assign buddy_perr_first = !first_word_ok || (record_tag(
      first_record
  ) && !record_parity_ok(
      first_record
  ));
  assign buddy_perr_second = IsResult && (op_order_i != '0) && !second_word_ok;
  assign buddy_free = first_record_ok && (!IsResult || (op_order_i == '0) || second_ok(
      rd_data_q[1], op_order_i
  ));
  // Once an order has had its list abandoned, a tagged buddy off the head may
  // be a block left behind, so only the head is then taken as a member
  assign off_head_member = !stray_i && (count_i != unit_t'(1));
  assign buddy_member = buddy_free && list_i && ((head_i == buddy_i) || off_head_member);

  // A head's next may not lead back into the pair being merged
  assign next_apart = (first_next == NullLink) || ((unit_t'(first_next) != buddy_i)
      && (unit_t'(first_next) != op_base_i));
  assign links_in_pool = link_ok(first_prev, op_mask_i) && link_ok(first_next, op_mask_i);
  assign buddy_links_ok = links_in_pool && next_apart;

  // Neighbours of a non-head buddy must be distinct blocks in other rows
  always_comb begin
    unit_t prev_unit;
    unit_t next_unit;
    prev_unit = unit_t'(first_prev);
    next_unit = unit_t'(first_next);
    buddy_shape_ok = (first_prev != NullLink) && (prev_unit != buddy_i) && (prev_unit != op_base_i);
    if (first_next != NullLink) begin
      buddy_shape_ok &= (next_unit != buddy_i) && (next_unit != op_base_i);
      buddy_shape_ok &= next_unit != prev_unit;
      if (order_zero_node) buddy_shape_ok &= (next_unit >> 1) != (prev_unit >> 1);
    end
  end

  assign pop_ok = first_record_ok && link_ok(
      first_next, op_mask_i
  ) && (first_next != link_of(
      1'b1, op_base_i
  ));

  // Unlink neighbours: each must be a record of the order that points back at the buddy
  assign prev_record_ok = first_record_ok && (first_next == link_of(1'b1, buddy_i));
  assign next_record_ok = !next_valid_i || (second_word_ok && record_parity_ok(
      second_record
  ) && record_tag(
      second_record
  ) && record_order_ok(
      second_record, op_order_i
  ) && (record_prev(
      second_record
  ) == link_of(
      1'b1, buddy_i
  )));
  assign prev_perr = !first_word_ok || !record_parity_ok(first_record);
  assign next_perr = next_valid_i && (!second_word_ok || !record_parity_ok(second_record));
  assign head_record_ok = first_record_ok && (next_i != op_base_i)
      && !(order_zero_node && ((next_i >> 1) == (op_base_i >> 1)));

  // The pool acts on the checks a clock after the last word arrives, because
  // the record checks and the list decision do not fit one clock together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_o <= '0;
    end else begin
      check_o <= '{
          buddy_perr_first: buddy_perr_first,
          buddy_perr_second: buddy_perr_second,
          buddy_member: buddy_member,
          buddy_links_ok: buddy_links_ok,
          buddy_shape_ok: buddy_shape_ok,
          head_is_buddy: head_i == buddy_i,
          pop_ok: pop_ok,
          prev_record_ok: prev_record_ok,
          next_record_ok: next_record_ok,
          prev_perr: prev_perr,
          next_perr: next_perr,
          head_record_ok: head_record_ok
      };
    end
  end

  // A new free block's record: its first row, then for a result block of order
  // one or more the second row
  function automatic gbl_mnt_req_t new_block_write(input unit_t base, input order_t order,
                                                   input link_t next, input logic second);
    gbl_mnt_req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.we    = 1'b1;
    if (second) begin
      req.addr  = row_of(base) + MntAddrWidth'(1);
      req.wdata = record_second(order);
    end else begin
      req.addr  = row_of(base);
      req.wdata = row_with('0, base, order, record_new(order, next));
    end
    return req;
  endfunction

  function automatic logic new_block_last(input order_t order, input logic second);
    return second || !IsResult || (order == '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Table request
  // ---------------------------------------------------------------------------

  // The build's steps go by the list flag registered a clock ahead, which
  // keeps the list read out of the last-write decision. The build pauses
  // three clocks after each block, so the register has caught up by then.
  logic [StepWidth-1:0] build_step;

  assign build_step = step_i + StepWidth'(!listed_i);

  always_comb begin
    mnt_req_o  = '0;
    req_lock_o = 1'b0;
    req_last_o = 1'b0;
    unique case (state_i)
      // Initial lists. A block whose list already holds one first links that
      // one back to it, then writes its own record as the new head.
      SeqBuild: begin
        mnt_req_o.we = 1'b1;
        unique case (build_step)
          2'd0: begin
            mnt_req_o.addr = row_of(head_i);
            mnt_req_o.wdata = row_with(
              '0,
              head_i,
              op_order_i,
              record_with_prev(
                record_new(op_order_i, NullLink), link_of(1'b1, op_base_i))
            );
          end
          2'd1: begin
            mnt_req_o  = new_block_write(op_base_i, op_order_i, link_of(list_i, head_i), 1'b0);
            req_last_o = new_block_last(op_order_i, 1'b0);
          end
          default: begin
            mnt_req_o  = new_block_write(op_base_i, op_order_i, NullLink, 1'b1);
            req_last_o = 1'b1;
          end
        endcase
      end

      SeqPopRead: begin
        mnt_req_o.addr = row_of(op_base_i);
        req_lock_o     = order_zero_node;
        req_last_o     = 1'b1;
      end

      // Upper halves become free blocks, then the block's own tag is cleared
      SeqSplit: begin
        mnt_req_o.we = 1'b1;
        if (!split_clear_i) begin
          mnt_req_o  = new_block_write(split_unit_i, split_order_i, NullLink, step_i[0]);
          req_last_o = new_block_last(split_order_i, step_i[0]);
        end else begin
          mnt_req_o.addr = row_of(op_base_i);
          req_last_o     = 1'b1;
          if (!IsResult && (op_order_i == '0)) begin
            mnt_req_o.wdata = row_with(rd_data_q[0], op_base_i, '0, '0);
          end else if (!IsResult && (op_target_i == '0)) begin
            mnt_req_o.wdata = row_with('0, op_base_i | unit_t'(1), '0, record_new('0, NullLink));
          end
        end
      end

      SeqBuddyRead: begin
        mnt_req_o.addr = row_of(buddy_i) + MntAddrWidth'(step_i[0]);
        req_lock_o     = order_zero_node;
        req_last_o     = step_i[0] || !IsResult || (op_order_i == '0);
      end

      SeqUnlinkRead: begin
        mnt_req_o.addr = step_i[0] ? row_of(next_i) : row_of(prev_i);
        req_lock_o     = order_zero_node;
        req_last_o     = step_i[0] || !next_valid_i;
      end

      // Prev skips the buddy forward, next skips it back, then the buddy's
      // first row is cleared (an order-0 node buddy shares it with the block)
      SeqUnlinkWrite: begin
        mnt_req_o.we = 1'b1;
        unique case (step_i)
          2'd0: begin
            mnt_req_o.addr = row_of(prev_i);
            mnt_req_o.wdata = row_with(
              rd_data_q[0],
              prev_i,
              op_order_i,
              record_with_next(
                record_of(rd_data_q[0], prev_i), link_of(next_valid_i, next_i))
            );
          end
          2'd1: begin
            mnt_req_o.addr = row_of(next_i);
            mnt_req_o.wdata = row_with(
              rd_data_q[1],
              next_i,
              op_order_i,
              record_with_prev(
                second_record, link_of(1'b1, prev_i))
            );
          end
          default: begin
            mnt_req_o.addr = row_of(buddy_i);
            req_last_o     = 1'b1;
          end
        endcase
      end

      SeqInsertRead: begin
        mnt_req_o.addr = row_of(head_i);
        req_lock_o     = order_zero_node;
        req_last_o     = 1'b1;
      end

      // Old head points back to the block, then the block's record
      SeqInsertWrite: begin
        mnt_req_o.we = 1'b1;
        unique case (step_i)
          2'd0: begin
            mnt_req_o.addr = row_of(next_i);
            mnt_req_o.wdata = row_with(
              rd_data_q[0],
              next_i,
              op_order_i,
              record_with_prev(
                record_of(rd_data_q[0], next_i), link_of(1'b1, op_base_i))
            );
          end
          2'd1: begin
            mnt_req_o.addr = row_of(op_base_i);
            mnt_req_o.wdata = row_with(
              keep_row_q,
              op_base_i,
              op_order_i,
              record_new(
                op_order_i, link_of(next_valid_i, next_i))
            );
            req_last_o = !IsResult || (op_order_i == '0);
          end
          default: begin
            mnt_req_o.addr  = row_of(op_base_i) + MntAddrWidth'(1);
            mnt_req_o.wdata = record_second(op_order_i);
            req_last_o      = 1'b1;
          end
        endcase
      end

      // Last row of an odd array in a whole block, both halves cleared
      SeqPadWrite: begin
        mnt_req_o.we   = 1'b1;
        mnt_req_o.addr = row_of(pad_unit_i);
        req_last_o     = 1'b1;
      end

      default: ;
    endcase

    // Registered in the pool
    mnt_req_o.valid = req_valid_q;
  end

endmodule
