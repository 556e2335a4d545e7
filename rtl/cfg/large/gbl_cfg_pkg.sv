// Large build: spine
package gbl_cfg_pkg;

  // VRFs and ports
  localparam int unsigned VrfCount = 1024;
  localparam int unsigned PortCount = 256;

  // Trie geometry
  localparam int unsigned Stride = 6;
  localparam int unsigned V4AddrWidth = 32;
  localparam int unsigned V6AddrWidth = 64;
  localparam int unsigned V4Levels = 6;
  localparam int unsigned V6Levels = 11;

  // Node bank rows per level, level 0 being the root table
  localparam int unsigned Levels = 11;
  localparam int unsigned NodeRows[Levels] = '{
      2048, 6144, 20480, 61440, 100352, 18432, 24576, 32768, 45056, 12288, 6144
  };
  localparam int unsigned NodePtrWidth = 18;
  localparam int unsigned ResultWords = 71680;
  localparam int unsigned ResultPtrWidth = 19;
  localparam int unsigned ResultLanes = 8;
  localparam int unsigned NodeLanes = 8;

  // Long-prefix unit
  localparam int unsigned HostSets = 4096;
  localparam int unsigned TernaryEntries = 32;

  // Next hops and groups
  localparam int unsigned NexthopCount = 65536;
  localparam int unsigned UnderlayGroups = 4096;
  localparam int unsigned UnderlayBuckets = 131072;
  localparam int unsigned OverlayGroups = 1024;
  localparam int unsigned OverlayBuckets = 16384;
  localparam int unsigned MemberCount = 512;
  localparam int unsigned GroupLog2Min = 4;
  localparam int unsigned GroupLog2Max = 12;

endpackage
