// Node allocator pool sequence states and counter steps
package gbl_node_alloc_pkg;
  import gbl_pkg::*;

  typedef enum logic [3:0] {
    SeqBuild,
    SeqIdle,
    SeqPopRead,
    SeqPopCheck,
    SeqSplit,
    SeqFreeStep,
    SeqBuddyRead,
    SeqBuddyCheck,
    SeqUnlinkRead,
    SeqUnlinkCheck,
    SeqUnlinkWrite,
    SeqInsertRead,
    SeqInsertCheck,
    SeqInsertWrite
  } gbl_alloc_seq_e;

  typedef enum logic [1:0] {
    StatHold,
    StatFreeUp,
    StatFreeDown,
    StatLeak
  } gbl_alloc_stat_e;

  // Counter change decided in one clock and applied in the next
  typedef struct packed {
    gbl_alloc_stat_e          kind;
    logic [OrderWidth-1:0]    order;
    logic [PoolAddrWidth-1:0] blocks;
    logic                     granted;
    logic [OrderWidth-1:0]    grant_order;
    logic                     returned;
    logic [OrderWidth-1:0]    return_order;
  } gbl_alloc_stat_step_t;

  // Record checks of the words read, registered for the decision a clock later
  typedef struct packed {
    logic buddy_perr_first;
    logic buddy_perr_second;
    logic buddy_member;
    logic buddy_links_ok;
    logic buddy_shape_ok;
    logic head_is_buddy;
    logic pop_ok;
    logic prev_record_ok;
    logic next_record_ok;
    logic prev_perr;
    logic next_perr;
    logic head_record_ok;
  } gbl_alloc_check_t;

endpackage
