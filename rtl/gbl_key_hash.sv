// Flow hashes of a lookup key with per-VRF seeds
//
// The key is held for two clocks while its VRF's seed row is read, and the
// endpoint order for symmetric mode is compared on the way. When the seed word
// returns in clock 3 we check its parity, let its symmetric bit pick the order
// and register the 40-byte flow string. Both CRCs are linear, so the string and
// the seed go through separate constant XOR networks and meet in the output
// register, together with the constant that the zlib convention adds.
module gbl_key_hash
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       lk_valid_i,
    input  gbl_key_t                   lk_key_i,
    input  gbl_mnt_req_t [MntReqs-1:0] seed_mnt_req_i,
    output logic         [MntReqs-1:0] seed_mnt_gnt_o,
    output gbl_mnt_rsp_t [MntReqs-1:0] seed_mnt_rsp_o,
    output gbl_perr_t                  perr_o,
    output logic                       hash_valid_o,
    output gbl_hash_t                  hash_o,
    output logic                       hash_perr_o
);

  // ---------------------------------------------------------------------------
  // Flow string and CRC geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned MsgBytes = 40;
  localparam int unsigned MsgWidth = 8 * MsgBytes;
  localparam int unsigned ChunkWidth = 64;
  localparam int unsigned Chunks = MsgWidth / ChunkWidth;
  localparam int unsigned Crc32Width = 32;
  localparam int unsigned Crc16Width = 16;
  localparam int unsigned FlowFieldWidth = 24;

  // CRC-32 runs reflected (bit 0 is the next to shift out), CRC-16 MSB first
  localparam logic [Crc32Width-1:0] Crc32Poly = 32'hEDB8_8320;
  localparam logic [Crc16Width-1:0] Crc16Poly = 16'h1021;

  localparam int unsigned SeedWidth = $bits(gbl_seed_t);
  localparam int unsigned SeedWordWidth = SeedWidth + 1;
  localparam int unsigned SeedAddrBits = (VrfCount > 1) ? $clog2(VrfCount) : 1;

  typedef logic [Crc32Width-1:0][MsgWidth-1:0] crc32_msg_masks_t;
  typedef logic [Crc16Width-1:0][MsgWidth-1:0] crc16_msg_masks_t;
  typedef logic [Crc32Width-1:0][Crc32Width-1:0] crc32_seed_masks_t;
  typedef logic [Crc16Width-1:0][Crc16Width-1:0] crc16_seed_masks_t;

  // Endpoints after the IPv4 mask, before ordering
  typedef struct packed {
    logic [AddrWidth-1:0]      src_addr;
    logic [AddrWidth-1:0]      dst_addr;
    logic [7:0]                protocol;
    logic [15:0]               src_port;
    logic [15:0]               dst_port;
    logic [FlowFieldWidth-1:0] flow_label;
  } flow_fields_t;

  // ---------------------------------------------------------------------------
  // Constant XOR masks
  // ---------------------------------------------------------------------------

  // Each function runs the bit-serial register over symbolic inputs. Register
  // bit i holds the set of inputs whose XOR it equals, so the result is the
  // mask of inputs for each CRC bit.

  // String bits of CRC-32, zero initial register; byte 0 is the top byte of
  // the string and each byte enters least significant bit first
  function automatic crc32_msg_masks_t crc32_msg_masks();
    crc32_msg_masks_t    state;
    logic [MsgWidth-1:0] feedback;
    for (int unsigned crc_bit = 0; crc_bit < Crc32Width; crc_bit++) begin
      state[crc_bit] = '0;
    end
    for (int unsigned byte_idx = 0; byte_idx < MsgBytes; byte_idx++) begin
      for (int unsigned bit_idx = 0; bit_idx < 8; bit_idx++) begin
        feedback = state[0];
        feedback[MsgWidth-8*(byte_idx+1)+bit_idx] ^= 1'b1;
        for (int unsigned crc_bit = 0; crc_bit < Crc32Width - 1; crc_bit++) begin
          state[crc_bit] = state[crc_bit+1] ^ (Crc32Poly[crc_bit] ? feedback : '0);
        end
        state[Crc32Width-1] = Crc32Poly[Crc32Width-1] ? feedback : '0;
      end
    end
    return state;
  endfunction

  // Initial register of CRC-32 carried through the whole string of zeros
  function automatic crc32_seed_masks_t crc32_seed_masks();
    crc32_seed_masks_t                  state;
    logic              [Crc32Width-1:0] feedback;
    for (int unsigned crc_bit = 0; crc_bit < Crc32Width; crc_bit++) begin
      state[crc_bit]          = '0;
      state[crc_bit][crc_bit] = 1'b1;
    end
    for (int unsigned step = 0; step < MsgWidth; step++) begin
      feedback = state[0];
      for (int unsigned crc_bit = 0; crc_bit < Crc32Width - 1; crc_bit++) begin
        state[crc_bit] = state[crc_bit+1] ^ (Crc32Poly[crc_bit] ? feedback : '0);
      end
      state[Crc32Width-1] = Crc32Poly[Crc32Width-1] ? feedback : '0;
    end
    return state;
  endfunction

  // String bits of CRC-16, most significant string bit first
  function automatic crc16_msg_masks_t crc16_msg_masks();
    crc16_msg_masks_t    state;
    logic [MsgWidth-1:0] feedback;
    for (int unsigned crc_bit = 0; crc_bit < Crc16Width; crc_bit++) begin
      state[crc_bit] = '0;
    end
    for (int unsigned step = 0; step < MsgWidth; step++) begin
      feedback = state[Crc16Width-1];
      feedback[MsgWidth-1-step] ^= 1'b1;
      for (int unsigned crc_bit = Crc16Width - 1; crc_bit > 0; crc_bit--) begin
        state[crc_bit] = state[crc_bit-1] ^ (Crc16Poly[crc_bit] ? feedback : '0);
      end
      state[0] = Crc16Poly[0] ? feedback : '0;
    end
    return state;
  endfunction

  function automatic crc16_seed_masks_t crc16_seed_masks();
    crc16_seed_masks_t                  state;
    logic              [Crc16Width-1:0] feedback;
    for (int unsigned crc_bit = 0; crc_bit < Crc16Width; crc_bit++) begin
      state[crc_bit]          = '0;
      state[crc_bit][crc_bit] = 1'b1;
    end
    for (int unsigned step = 0; step < MsgWidth; step++) begin
      feedback = state[Crc16Width-1];
      for (int unsigned crc_bit = Crc16Width - 1; crc_bit > 0; crc_bit--) begin
        state[crc_bit] = state[crc_bit-1] ^ (Crc16Poly[crc_bit] ? feedback : '0);
      end
      state[0] = Crc16Poly[0] ? feedback : '0;
    end
    return state;
  endfunction

  // zlib inverts the register before and after the string. For a fixed length
  // that adds crc32(zeros, 0), which is the seed network applied to all ones,
  // inverted.
  function automatic logic [Crc32Width-1:0] crc32_offset(input crc32_seed_masks_t masks);
    logic [Crc32Width-1:0] offset;
    for (int unsigned crc_bit = 0; crc_bit < Crc32Width; crc_bit++) begin
      offset[crc_bit] = !(^masks[crc_bit]);
    end
    return offset;
  endfunction

  localparam crc32_msg_masks_t Crc32MsgMasks = crc32_msg_masks();
  localparam crc32_seed_masks_t Crc32SeedMasks = crc32_seed_masks();
  localparam crc16_msg_masks_t Crc16MsgMasks = crc16_msg_masks();
  localparam crc16_seed_masks_t Crc16SeedMasks = crc16_seed_masks();
  localparam logic [Crc32Width-1:0] Crc32Offset = crc32_offset(Crc32SeedMasks);

  // ---------------------------------------------------------------------------
  // Seed table
  // ---------------------------------------------------------------------------

  logic                     key_arb_req_c1;
  logic [ SeedAddrBits-1:0] key_arb_addr_c1;
  logic                     arb_sram_req;
  logic                     arb_sram_we;
  logic                     arb_sram_fill;
  logic [ SeedAddrBits-1:0] arb_sram_addr;
  logic [SeedWordWidth-1:0] arb_sram_wdata;
  logic [SeedWordWidth-1:0] sram_arb_rdata;
  logic                     arb_sram_lanes;
  logic                     arb_sram_lane;
  logic [SeedWordWidth-1:0] unused_arb_row_rdata;

  // Rows at or above VrfCount do not exist, so those keys leave the port free
  assign key_arb_req_c1  = lk_valid_i && (32'(lk_key_i.vrf) < VrfCount);
  assign key_arb_addr_c1 = lk_key_i.vrf[SeedAddrBits-1:0];

  gbl_port_arbiter #(
      .Depth(VrfCount),
      .Width(SeedWordWidth)
  ) u_seed_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (key_arb_req_c1),
      .lk_we_i        (1'b0),
      .lk_addr_i      (key_arb_addr_c1),
      .lk_wdata_i     ('0),
      .mnt_req_i      (seed_mnt_req_i),
      .mnt_gnt_o      (seed_mnt_gnt_o),
      .mnt_rsp_o      (seed_mnt_rsp_o),
      .mnt_row_rdata_o(unused_arb_row_rdata),
      .sram_req_o     (arb_sram_req),
      .sram_we_o      (arb_sram_we),
      .sram_fill_o    (arb_sram_fill),
      .sram_addr_o    (arb_sram_addr),
      .sram_lanes_o   (arb_sram_lanes),
      .sram_lane_o    (arb_sram_lane),
      .sram_wdata_o   (arb_sram_wdata),
      .sram_rdata_i   (sram_arb_rdata)
  );

  gbl_sram_sp #(
      .Depth(VrfCount),
      .Width(SeedWordWidth)
  ) u_seed_sram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (arb_sram_req),
      .we_i   (arb_sram_we),
      .fill_i (arb_sram_fill),
      .addr_i (arb_sram_addr),
      .lanes_i(arb_sram_lanes),
      .lane_i (arb_sram_lane),
      .wdata_i(arb_sram_wdata),
      .rdata_o(sram_arb_rdata)
  );

  // ---------------------------------------------------------------------------
  // Clock 1: mask the key
  // ---------------------------------------------------------------------------

  localparam int unsigned OrderChunkWidth = 32;
  localparam int unsigned OrderChunks = AddrWidth / OrderChunkWidth;

  flow_fields_t                   key_fields_c1;
  logic         [OrderChunks-1:0] order_greater_c1;
  logic         [OrderChunks-1:0] order_equal_c1;
  logic                           order_port_greater_c1;
  logic                           unused_key_fields;
  logic                           key_valid_c2;
  logic                           key_seed_read_c2;
  logic         [   VrfWidth-1:0] key_vrf_c2;
  flow_fields_t                   key_fields_c2;
  logic         [OrderChunks-1:0] order_greater_c2;
  logic         [OrderChunks-1:0] order_equal_c2;
  logic                           order_port_greater_c2;

  always_comb begin
    key_fields_c1.src_addr   = lk_key_i.src_addr;
    key_fields_c1.dst_addr   = lk_key_i.dst_addr;
    key_fields_c1.protocol   = lk_key_i.protocol;
    key_fields_c1.src_port   = lk_key_i.src_port;
    key_fields_c1.dst_port   = lk_key_i.dst_port;
    key_fields_c1.flow_label = FlowFieldWidth'(lk_key_i.flow_label);
    if (lk_key_i.family == FamilyV4) begin
      key_fields_c1.src_addr   = AddrWidth'(lk_key_i.src_addr[31:0]);
      key_fields_c1.dst_addr   = AddrWidth'(lk_key_i.dst_addr[31:0]);
      key_fields_c1.flow_label = '0;
    end
  end

  // Endpoint order by 32-bit chunks
  // The full 128-bit compare does not fit in clock 2 beside the chunk merge,
  // so each chunk is compared here and clock 2 only ripples the four results.
  for (genvar chunk = 0; chunk < OrderChunks; chunk++) begin : g_order
    assign order_greater_c1[chunk] = key_fields_c1.src_addr[chunk*OrderChunkWidth+:OrderChunkWidth] >
        key_fields_c1.dst_addr[chunk*OrderChunkWidth+:OrderChunkWidth];
    assign order_equal_c1[chunk] = key_fields_c1.src_addr[chunk*OrderChunkWidth+:OrderChunkWidth] ==
        key_fields_c1.dst_addr[chunk*OrderChunkWidth+:OrderChunkWidth];
  end

  assign order_port_greater_c1 = key_fields_c1.src_port > key_fields_c1.dst_port;

  // Key id and ingress port travel outside this unit
  assign unused_key_fields = ^{lk_key_i.key_id, lk_key_i.ingress_port};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_c2     <= 1'b0;
      key_seed_read_c2 <= 1'b0;
    end else begin
      key_valid_c2     <= lk_valid_i;
      key_seed_read_c2 <= key_arb_req_c1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_vrf_c2            <= '0;
      key_fields_c2         <= '0;
      order_greater_c2      <= '0;
      order_equal_c2        <= '0;
      order_port_greater_c2 <= 1'b0;
    end else if (lk_valid_i) begin
      key_vrf_c2            <= lk_key_i.vrf;
      key_fields_c2         <= key_fields_c1;
      order_greater_c2      <= order_greater_c1;
      order_equal_c2        <= order_equal_c1;
      order_port_greater_c2 <= order_port_greater_c1;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 2: endpoint order
  // ---------------------------------------------------------------------------

  logic                        key_reverse_c2;
  logic                        key_valid_c3;
  logic                        key_seed_read_c3;
  logic         [VrfWidth-1:0] key_vrf_c3;
  logic                        key_reverse_c3;
  flow_fields_t                key_fields_c3;

  // Addresses first, ports on a tie
  always_comb begin
    key_reverse_c2 = order_port_greater_c2;
    for (int chunk = 0; chunk < OrderChunks; chunk++) begin
      key_reverse_c2 = order_greater_c2[chunk] || (order_equal_c2[chunk] && key_reverse_c2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_c3     <= 1'b0;
      key_seed_read_c3 <= 1'b0;
    end else begin
      key_valid_c3     <= key_valid_c2;
      key_seed_read_c3 <= key_seed_read_c2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_vrf_c3     <= '0;
      key_reverse_c3 <= 1'b0;
      key_fields_c3  <= '0;
    end else if (key_valid_c2) begin
      key_vrf_c3     <= key_vrf_c2;
      key_reverse_c3 <= key_reverse_c2;
      key_fields_c3  <= key_fields_c2;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 3: seed check and flow string
  // ---------------------------------------------------------------------------

  gbl_seed_t                  seed_entry_c3;
  logic                       seed_perr_c3;
  logic                       flow_swap_c3;
  logic      [  MsgWidth-1:0] flow_msg_c3;
  logic                       flow_valid_c4;
  logic                       flow_perr_c4;
  logic      [  MsgWidth-1:0] flow_msg_c4;
  logic      [Crc32Width-1:0] flow_seed32_c4;
  logic      [Crc16Width-1:0] flow_seed16_c4;

  assign seed_entry_c3 = gbl_seed_t'(sram_arb_rdata[SeedWidth-1:0]);

  // The port holds the last word read, so only a real read can report parity
  assign seed_perr_c3  = key_seed_read_c3 && (^sram_arb_rdata);
  assign flow_swap_c3  = seed_entry_c3.symmetric && key_reverse_c3;

  always_comb begin
    if (flow_swap_c3) begin
      flow_msg_c3 = {
        key_fields_c3.dst_addr,
        key_fields_c3.src_addr,
        key_fields_c3.protocol,
        key_fields_c3.dst_port,
        key_fields_c3.src_port,
        key_fields_c3.flow_label
      };
    end else begin
      flow_msg_c3 = {
        key_fields_c3.src_addr,
        key_fields_c3.dst_addr,
        key_fields_c3.protocol,
        key_fields_c3.src_port,
        key_fields_c3.dst_port,
        key_fields_c3.flow_label
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_valid_c4 <= 1'b0;
    end else begin
      flow_valid_c4 <= key_valid_c3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_perr_c4   <= 1'b0;
      flow_msg_c4    <= '0;
      flow_seed32_c4 <= '0;
      flow_seed16_c4 <= '0;
    end else if (key_valid_c3) begin
      flow_perr_c4   <= seed_perr_c3;
      flow_msg_c4    <= flow_msg_c3;
      flow_seed32_c4 <= seed_entry_c3.crc32_seed;
      flow_seed16_c4 <= seed_entry_c3.crc16_seed;
    end
  end

  // Parity report
  logic                perr_valid_c4;
  logic [VrfWidth-1:0] perr_vrf_c4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_valid_c4 <= 1'b0;
    end else begin
      perr_valid_c4 <= seed_perr_c3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_vrf_c4 <= '0;
    end else if (seed_perr_c3) begin
      perr_vrf_c4 <= key_vrf_c3;
    end
  end

  assign perr_o.valid    = perr_valid_c4;
  assign perr_o.table_id = TblSeed;
  assign perr_o.addr     = MntAddrWidth'(perr_vrf_c4);

  // ---------------------------------------------------------------------------
  // Clock 4: string CRCs per chunk
  // ---------------------------------------------------------------------------

  logic [    Chunks-1:0][Crc32Width-1:0] chunk_crc32_c4;
  logic [    Chunks-1:0][Crc16Width-1:0] chunk_crc16_c4;
  logic                                  chunk_valid_c5;
  logic                                  chunk_perr_c5;
  logic [    Chunks-1:0][Crc32Width-1:0] chunk_crc32_c5;
  logic [    Chunks-1:0][Crc16Width-1:0] chunk_crc16_c5;
  logic [Crc32Width-1:0]                 chunk_seed32_c5;
  logic [Crc16Width-1:0]                 chunk_seed16_c5;

  always_comb begin
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      for (int unsigned crc_bit = 0; crc_bit < Crc32Width; crc_bit++) begin
        chunk_crc32_c4[chunk][crc_bit] = ^(flow_msg_c4[chunk*ChunkWidth+:ChunkWidth] &
                                           Crc32MsgMasks[crc_bit][chunk*ChunkWidth+:ChunkWidth]);
      end
      for (int unsigned crc_bit = 0; crc_bit < Crc16Width; crc_bit++) begin
        chunk_crc16_c4[chunk][crc_bit] = ^(flow_msg_c4[chunk*ChunkWidth+:ChunkWidth] &
                                           Crc16MsgMasks[crc_bit][chunk*ChunkWidth+:ChunkWidth]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_c5 <= 1'b0;
    end else begin
      chunk_valid_c5 <= flow_valid_c4;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_perr_c5   <= 1'b0;
      chunk_crc32_c5  <= '0;
      chunk_crc16_c5  <= '0;
      chunk_seed32_c5 <= '0;
      chunk_seed16_c5 <= '0;
    end else if (flow_valid_c4) begin
      chunk_perr_c5   <= flow_perr_c4;
      chunk_crc32_c5  <= chunk_crc32_c4;
      chunk_crc16_c5  <= chunk_crc16_c4;
      chunk_seed32_c5 <= flow_seed32_c4;
      chunk_seed16_c5 <= flow_seed16_c4;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 5: string sum and seed networks
  // ---------------------------------------------------------------------------

  logic [Crc32Width-1:0] msg_crc32_c5;
  logic [Crc16Width-1:0] msg_crc16_c5;
  logic [Crc32Width-1:0] seed_crc32_c5;
  logic [Crc16Width-1:0] seed_crc16_c5;
  logic                  part_valid_c6;
  logic                  part_perr_c6;
  logic [Crc32Width-1:0] msg_crc32_c6;
  logic [Crc16Width-1:0] msg_crc16_c6;
  logic [Crc32Width-1:0] seed_crc32_c6;
  logic [Crc16Width-1:0] seed_crc16_c6;

  always_comb begin
    msg_crc32_c5 = '0;
    msg_crc16_c5 = '0;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      msg_crc32_c5 ^= chunk_crc32_c5[chunk];
      msg_crc16_c5 ^= chunk_crc16_c5[chunk];
    end
  end

  always_comb begin
    for (int unsigned crc_bit = 0; crc_bit < Crc32Width; crc_bit++) begin
      seed_crc32_c5[crc_bit] = ^(chunk_seed32_c5 & Crc32SeedMasks[crc_bit]);
    end
    for (int unsigned crc_bit = 0; crc_bit < Crc16Width; crc_bit++) begin
      seed_crc16_c5[crc_bit] = ^(chunk_seed16_c5 & Crc16SeedMasks[crc_bit]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_c6 <= 1'b0;
    end else begin
      part_valid_c6 <= chunk_valid_c5;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_perr_c6  <= 1'b0;
      msg_crc32_c6  <= '0;
      msg_crc16_c6  <= '0;
      seed_crc32_c6 <= '0;
      seed_crc16_c6 <= '0;
    end else if (chunk_valid_c5) begin
      part_perr_c6  <= chunk_perr_c5;
      msg_crc32_c6  <= msg_crc32_c5;
      msg_crc16_c6  <= msg_crc16_c5;
      seed_crc32_c6 <= seed_crc32_c5;
      seed_crc16_c6 <= seed_crc16_c5;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock 6: output register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_valid_o <= 1'b0;
    end else begin
      hash_valid_o <= part_valid_c6;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_perr_o <= 1'b0;
      hash_o      <= '0;
    end else if (part_valid_c6) begin
      hash_perr_o  <= part_perr_c6;
      hash_o.crc32 <= msg_crc32_c6 ^ seed_crc32_c6 ^ Crc32Offset;
      hash_o.crc16 <= msg_crc16_c6 ^ seed_crc16_c6;
    end
  end

  // The stages above are built for the wrapper's read latency
  if (SramReadLatency != 2) begin : g_read_latency
    $error("the read stages are built for a read latency of two clocks");
  end

endmodule
