// Route engine and node allocator with their shared table ports
//
// The route engine and the allocator both reach the node banks of levels 1 and
// up and the result memory through the engine requester of each table. A share
// module per table passes their requests round-robin and keeps a read-modify-
// write of one requester together. The root table belongs to the engine alone.
module gbl_route_unit
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    init_done_i,
    output logic                                    ready_o,
    input  logic                                    cmd_valid_i,
    output logic                                    cmd_ready_o,
    input  gbl_eng_cmd_t                            cmd_i,
    output logic                                    cpl_valid_o,
    input  logic                                    cpl_ready_i,
    output gbl_eng_cpl_t                            cpl_o,
    input  logic            [DrainCountWidth-1:0]   admit_count_i,
    input  logic            [DrainCountWidth-1:0]   retire_count_i,
    output gbl_mnt_req_t    [         Levels:0]     mnt_req_o,
    input  logic            [         Levels:0]     mnt_gnt_i,
    input  gbl_mnt_rsp_t    [         Levels:0]     mnt_rsp_i,
    output gbl_result_row_t                         res_row_wdata_o,
    input  gbl_result_row_t                         res_row_rdata_i,
    output gbl_node_line_t  [       Levels-1:0]     node_line_wdata_o,
    input  gbl_node_line_t  [       Levels-1:0]     node_line_rdata_i,
    output gbl_perr_t                               route_perr_o,
    output gbl_perr_t                               alloc_perr_o,
    output gbl_pool_stat_t  [      PoolCount-1:0]   pool_stat_o,
    output logic            [                31:0]  leak_count_o
);

  logic                                 engine_alloc_valid;
  logic                                 alloc_engine_ready;
  gbl_alloc_req_t                       engine_alloc_req;
  logic                                 alloc_engine_done;
  gbl_alloc_rsp_t                       alloc_engine_rsp;
  logic                                 engine_free_valid;
  logic                                 alloc_engine_free_ready;
  gbl_free_t                            engine_alloc_free;

  gbl_mnt_req_t   [         Levels:0]   engine_mnt_req;
  logic           [         Levels:0]   engine_mnt_lock;
  logic           [         Levels:0]   engine_mnt_gnt;
  gbl_mnt_rsp_t   [         Levels:0]   engine_mnt_rsp;
  gbl_mnt_req_t   [      PoolCount-1:0] alloc_mnt_req;
  logic           [      PoolCount-1:0] alloc_mnt_lock;
  logic           [      PoolCount-1:0] alloc_mnt_gnt;
  gbl_mnt_rsp_t   [      PoolCount-1:0] alloc_mnt_rsp;

  gbl_route_engine u_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .cpl_valid_o    (cpl_valid_o),
      .cpl_ready_i    (cpl_ready_i),
      .cpl_o          (cpl_o),
      .admit_count_i  (admit_count_i),
      .retire_count_i (retire_count_i),
      .alloc_valid_o  (engine_alloc_valid),
      .alloc_ready_i  (alloc_engine_ready),
      .alloc_req_o    (engine_alloc_req),
      .alloc_done_i   (alloc_engine_done),
      .alloc_rsp_i    (alloc_engine_rsp),
      .free_valid_o   (engine_free_valid),
      .free_ready_i   (alloc_engine_free_ready),
      .free_o         (engine_alloc_free),
      .mnt_req_o      (engine_mnt_req),
      .mnt_lock_o     (engine_mnt_lock),
      .mnt_gnt_i      (engine_mnt_gnt),
      .mnt_rsp_i      (engine_mnt_rsp),
      .res_row_wdata_o(res_row_wdata_o),
      .res_row_rdata_i(res_row_rdata_i),
      .node_line_wdata_o(node_line_wdata_o),
      .node_line_rdata_i(node_line_rdata_i),
      .perr_o         (route_perr_o),
      .leak_count_o   (leak_count_o)
  );

  gbl_node_alloc u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .ready_o       (ready_o),
      .alloc_valid_i (engine_alloc_valid),
      .alloc_ready_o (alloc_engine_ready),
      .alloc_req_i   (engine_alloc_req),
      .alloc_done_o  (alloc_engine_done),
      .alloc_rsp_o   (alloc_engine_rsp),
      .free_valid_i  (engine_free_valid),
      .free_ready_o  (alloc_engine_free_ready),
      .free_i        (engine_alloc_free),
      .retire_count_i(retire_count_i),
      .mnt_req_o     (alloc_mnt_req),
      .mnt_lock_o    (alloc_mnt_lock),
      .mnt_gnt_i     (alloc_mnt_gnt),
      .mnt_rsp_i     (alloc_mnt_rsp),
      .perr_o        (alloc_perr_o),
      .pool_stat_o   (pool_stat_o)
  );

  // Root table, engine only
  assign mnt_req_o[0]      = engine_mnt_req[0];
  assign engine_mnt_gnt[0] = mnt_gnt_i[0];
  assign engine_mnt_rsp[0] = mnt_rsp_i[0];

  logic unused_root_lock;
  assign unused_root_lock = engine_mnt_lock[0];

  // Node banks of levels 1 and up, then the result memory, one pool each
  for (genvar pool = 0; pool < PoolCount; pool++) begin : g_share
    gbl_mnt_share u_share (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i ({alloc_mnt_req[pool], engine_mnt_req[pool+1]}),
        .lock_i({alloc_mnt_lock[pool], engine_mnt_lock[pool+1]}),
        .gnt_o ({alloc_mnt_gnt[pool], engine_mnt_gnt[pool+1]}),
        .rsp_o ({alloc_mnt_rsp[pool], engine_mnt_rsp[pool+1]}),
        .req_o (mnt_req_o[pool+1]),
        .gnt_i (mnt_gnt_i[pool+1]),
        .rsp_i (mnt_rsp_i[pool+1])
    );
  end

endmodule
