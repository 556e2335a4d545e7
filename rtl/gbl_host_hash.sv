// Host table set indexes of a VRF and IPv6 address
//
// The hash is zlib's CRC-32 of the VRF as two big-endian bytes followed by the
// sixteen address bytes, bit 127 first. The CRC is linear, so every output bit
// is a constant XOR network over the string and a constant that the initial
// register and the final inversion add. We build only the bits that the two set
// indexes use: the low bits for bank 0 and the bits from 16 up for bank 1.
module gbl_host_hash
  import gbl_pkg::*;
  import gbl_cfg_pkg::*;
#(
    localparam int unsigned SetWidth = (HostSets > 1) ? $clog2(HostSets) : 1
) (
    input  logic [ VrfWidth-1:0] vrf_i,
    input  logic [AddrWidth-1:0] addr_i,
    output logic [ SetWidth-1:0] set0_o,
    output logic [ SetWidth-1:0] set1_o
);

  localparam int unsigned MsgBytes = 18;
  localparam int unsigned MsgWidth = 8 * MsgBytes;
  localparam int unsigned VrfFieldWidth = 16;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned Bank1Lsb = 16;
  localparam logic [CrcWidth-1:0] CrcPoly = 32'hEDB8_8320;

  typedef logic [CrcWidth-1:0][MsgWidth-1:0] msg_masks_t;

  // Bit-serial register over symbolic inputs; register bit i holds the set of
  // string bits whose XOR it equals. Byte 0 is the top byte of the string and
  // each byte enters least significant bit first.
  function automatic msg_masks_t crc_msg_masks();
    msg_masks_t                state;
    logic       [MsgWidth-1:0] feedback;
    for (int unsigned crc_bit = 0; crc_bit < CrcWidth; crc_bit++) begin
      state[crc_bit] = '0;
    end
    for (int unsigned byte_idx = 0; byte_idx < MsgBytes; byte_idx++) begin
      for (int unsigned bit_idx = 0; bit_idx < 8; bit_idx++) begin
        feedback = state[0];
        feedback[MsgWidth-8*(byte_idx+1)+bit_idx] ^= 1'b1;
        for (int unsigned crc_bit = 0; crc_bit < CrcWidth - 1; crc_bit++) begin
          state[crc_bit] = state[crc_bit+1] ^ (CrcPoly[crc_bit] ? feedback : '0);
        end
        state[CrcWidth-1] = CrcPoly[CrcWidth-1] ? feedback : '0;
      end
    end
    return state;
  endfunction

  // All-ones register carried over a string of zeros, then inverted
  function automatic logic [CrcWidth-1:0] crc_offset();
    logic [CrcWidth-1:0] state;
    state = '1;
    for (int unsigned step = 0; step < MsgWidth; step++) begin
      state = state[0] ? ((state >> 1) ^ CrcPoly) : (state >> 1);
    end
    return ~state;
  endfunction

  localparam msg_masks_t CrcMsgMasks = crc_msg_masks();
  localparam logic [CrcWidth-1:0] CrcOffset = crc_offset();

  logic [MsgWidth-1:0] msg;

  assign msg = {VrfFieldWidth'(vrf_i), addr_i};

  for (genvar set_bit = 0; set_bit < SetWidth; set_bit++) begin : g_set_bit
    assign set0_o[set_bit] = (^(msg & CrcMsgMasks[set_bit])) ^ CrcOffset[set_bit];
    assign set1_o[set_bit] = (^(msg & CrcMsgMasks[Bank1Lsb+set_bit])) ^ CrcOffset[Bank1Lsb+set_bit];
  end

endmodule
