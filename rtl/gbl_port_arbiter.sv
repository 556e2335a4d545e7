// Port arbiter for one single-port table
//
// The lookup pipeline owns the port in every cycle it asks for it. In any other
// cycle initialization wins, and the engine, raw access and the scrubber share
// the port round-robin once initialization has finished. A granted read returns
// its word SramReadLatency cycles later on the requester's response. The fill
// flag reaches the RAM only with a granted initialization request. With
// RequestEarly the lookup asks one cycle ahead, the choice is made in that
// cycle and the RAM wrapper registers it, and the grant leaves a register in
// the access cycle. Initialization is the exception: its grant is given in the
// choosing cycle, so its row counter steps in time to be chosen in the next.
// With ResponseRegister the maintenance response leaves one more register, so
// a read returns its word a cycle later.
//
// With Lanes above one the table is a RAM of rows of Lanes words, word w in
// lane w mod Lanes. A lookup or a maintenance word access goes to the row of
// its word address with its own lane alone marked, and the wrapper returns
// that lane's word in lane 0. A maintenance request with lanes set is a row
// access, made only by the engine: its address names lane 0 of the row, a
// write takes the marked lanes from mnt_row_wdata_i, and a read returns the
// whole row on mnt_row_rdata_o beside the engine's response. A fill names a
// row and writes every lane.
module gbl_port_arbiter
  import gbl_pkg::*;
#(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit RequestEarly = 1'b0,
    parameter bit ResponseRegister = 1'b0,
    parameter int unsigned Lanes = 1,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned SramWidth = Lanes * Width,
    localparam int unsigned Rows = (Depth + Lanes - 1) / Lanes,
    localparam int unsigned RowAddrBits = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned LaneBits = (Lanes > 1) ? $clog2(Lanes) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           lk_req_i,
    input  logic                           lk_we_i,
    input  logic         [   AddrBits-1:0] lk_addr_i,
    input  logic         [      Width-1:0] lk_wdata_i,
    input  gbl_mnt_req_t [    MntReqs-1:0] mnt_req_i,
    output logic         [    MntReqs-1:0] mnt_gnt_o,
    output gbl_mnt_rsp_t [    MntReqs-1:0] mnt_rsp_o,
    input  logic         [  SramWidth-1:0] mnt_row_wdata_i = '0,
    output logic         [  SramWidth-1:0] mnt_row_rdata_o,
    output logic                           sram_req_o,
    output logic                           sram_we_o,
    output logic                           sram_fill_o,
    output logic         [RowAddrBits-1:0] sram_addr_o,
    output logic         [      Lanes-1:0] sram_lanes_o,
    output logic         [   LaneBits-1:0] sram_lane_o,
    output logic         [  SramWidth-1:0] sram_wdata_o,
    input  logic         [  SramWidth-1:0] sram_rdata_i
);

  localparam int unsigned ReqIdxWidth = $clog2(MntReqs);

  localparam int unsigned ReadStages = SramReadLatency + (RequestEarly ? 1 : 0);

  // Lane bits at the bottom of a word address
  localparam int unsigned LaneShift = (Lanes > 1) ? $clog2(Lanes) : 0;

  if ((Lanes == 0) || ((1 << LaneShift) != Lanes)) begin : g_lane_count
    $error("the lanes of a row must be a power of two");
  end

  if (Lanes > $bits(mnt_req_i[MntEngine].lanes)) begin : g_lane_mask
    $error("a request's lane mask is narrower than the row");
  end

  logic [    MntReqs-1:0]              req_valid;
  logic [    MntReqs-1:0]              grant;
  logic [    MntReqs-1:0]              grant_q;
  logic [ReqIdxWidth-1:0]              grant_idx;
  logic [ReqIdxWidth-1:0]              rr_last_q;
  logic [ ReadStages-1:0][MntReqs-1:0] read_grant_q;

  // A request granted in this cycle is used up, and its successor is not yet
  // known. Initialization sees its grant at once and is never held out. The
  // others wait until initialization has written every row, because a read
  // before then finds power-up contents and a write would be overwritten.
  assign req_valid[MntInit] = mnt_req_i[MntInit].valid;

  for (genvar req = MntInit + 1; req < MntReqs; req++) begin : g_valid
    assign req_valid[req] = mnt_req_i[req].valid && !mnt_req_i[MntInit].valid &&
        !(RequestEarly && grant_q[req]);
  end

  // Initialization first, then round-robin after the last winner
  always_comb begin
    int unsigned cand;
    grant     = '0;
    grant_idx = '0;
    cand      = 0;
    if (!lk_req_i) begin
      if (req_valid[MntInit]) begin
        grant[MntInit] = 1'b1;
        grant_idx      = ReqIdxWidth'(MntInit);
      end else begin
        for (int step = 1; step < MntReqs; step++) begin
          cand = 32'(rr_last_q) + 32'(step);
          if (cand >= MntReqs) cand = cand - (MntReqs - 1);
          if (grant == '0 && req_valid[ReqIdxWidth'(cand)]) begin
            grant[cand] = 1'b1;
            grant_idx   = ReqIdxWidth'(cand);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_last_q <= ReqIdxWidth'(MntReqs - 1);
    end else if ((grant != '0) && !grant[MntInit]) begin
      rr_last_q <= grant_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant;
    end
  end

  always_comb begin
    mnt_gnt_o          = RequestEarly ? grant_q : grant;
    mnt_gnt_o[MntInit] = grant[MntInit];
  end

  // Row and lanes of each request ahead of the grant's mux. Only the engine's
  // lanes are honoured, and only initialization fills.
  function automatic logic [RowAddrBits-1:0] word_row(input logic [MntAddrWidth-1:0] addr);
    return RowAddrBits'(addr >> LaneShift);
  endfunction

  function automatic logic [Lanes-1:0] word_lane(input logic [MntAddrWidth-1:0] addr);
    return Lanes'(1) << (addr & MntAddrWidth'(Lanes - 1));
  endfunction

  function automatic logic [LaneBits-1:0] word_lane_index(input logic [MntAddrWidth-1:0] addr);
    return (Lanes > 1) ? LaneBits'(addr & MntAddrWidth'(Lanes - 1)) : '0;
  endfunction

  logic                                engine_row;
  logic                                row_write;
  logic [MntReqs-1:0][RowAddrBits-1:0] req_row;
  logic [MntReqs-1:0][      Lanes-1:0] req_lanes;
  logic [MntReqs-1:0][   LaneBits-1:0] req_lane;

  assign engine_row = mnt_req_i[MntEngine].lanes[Lanes-1:0] != '0;
  assign row_write  = grant[MntEngine] && engine_row;

  always_comb begin
    for (int req = 0; req < MntReqs; req++) begin
      req_row[req]   = word_row(mnt_req_i[req].addr);
      req_lanes[req] = word_lane(mnt_req_i[req].addr);
      req_lane[req]  = word_lane_index(mnt_req_i[req].addr);
    end
    if (mnt_req_i[MntInit].fill) begin
      req_row[MntInit]   = mnt_req_i[MntInit].addr[RowAddrBits-1:0];
      req_lanes[MntInit] = '1;
      req_lane[MntInit]  = '0;
    end
    if (engine_row) begin
      req_lanes[MntEngine] = mnt_req_i[MntEngine].lanes[Lanes-1:0];
      req_lane[MntEngine]  = '0;
    end
  end

  // Port mux
  always_comb begin
    if (lk_req_i) begin
      sram_req_o   = 1'b1;
      sram_we_o    = lk_we_i;
      sram_fill_o  = 1'b0;
      sram_addr_o  = word_row(MntAddrWidth'(lk_addr_i));
      sram_lanes_o = word_lane(MntAddrWidth'(lk_addr_i));
      sram_lane_o  = word_lane_index(MntAddrWidth'(lk_addr_i));
      sram_wdata_o = {Lanes{lk_wdata_i}};
    end else begin
      sram_req_o   = grant != '0;
      sram_we_o    = mnt_req_i[grant_idx].we;
      sram_fill_o  = grant[MntInit] && mnt_req_i[MntInit].fill;
      sram_addr_o  = req_row[grant_idx];
      sram_lanes_o = req_lanes[grant_idx];
      sram_lane_o  = req_lane[grant_idx];
      sram_wdata_o = row_write ? mnt_row_wdata_i : {Lanes{mnt_req_i[grant_idx].wdata[Width-1:0]}};
    end
  end

  // Read return, SramReadLatency cycles after the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_grant_q <= '0;
    end else begin
      read_grant_q[0] <= lk_req_i ? '0 : (grant & {MntReqs{!mnt_req_i[grant_idx].we}});
      for (int stage = 1; stage < ReadStages; stage++) begin
        read_grant_q[stage] <= read_grant_q[stage-1];
      end
    end
  end

  // Response row, through one more register with ResponseRegister
  logic [  MntReqs-1:0] rsp_valid;
  logic [SramWidth-1:0] rsp_row;
  logic [    Width-1:0] rsp_word;

  if (ResponseRegister) begin : g_rsp_reg
    logic [  MntReqs-1:0] rsp_valid_q;
    logic [SramWidth-1:0] rsp_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q <= '0;
      end else begin
        rsp_valid_q <= read_grant_q[ReadStages-1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_data_q <= '0;
      end else if (read_grant_q[ReadStages-1] != '0) begin
        rsp_data_q <= sram_rdata_i;
      end
    end

    assign rsp_valid = rsp_valid_q;
    assign rsp_row   = rsp_data_q;
  end else begin : g_rsp_direct
    assign rsp_valid = read_grant_q[ReadStages-1];
    assign rsp_row   = sram_rdata_i;
  end

  // The wrapper puts a word read's lane in lane 0
  assign rsp_word = rsp_row[Width-1:0];

  for (genvar req = 0; req < MntReqs; req++) begin : g_rsp
    assign mnt_rsp_o[req].rvalid = rsp_valid[req];
    assign mnt_rsp_o[req].rdata  = MntDataWidth'(rsp_word);
  end

  // Every read's whole row, which the engine takes for its row reads
  assign mnt_row_rdata_o = rsp_row;

endmodule
