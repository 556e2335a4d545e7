// Formal build: 16-bit addresses, stride 2, 16 buckets
package gbl_cfg_pkg;

  // VRFs and ports
  localparam int unsigned VrfCount = 4;
  localparam int unsigned PortCount = 4;

  // Trie geometry
  localparam int unsigned Stride = 2;
  localparam int unsigned V4AddrWidth = 16;
  localparam int unsigned V6AddrWidth = 16;
  localparam int unsigned V4Levels = 8;
  localparam int unsigned V6Levels = 8;

  // Node bank rows per level, level 0 being the root table
  localparam int unsigned Levels = 8;
  localparam int unsigned NodeRows[Levels] = '{8, 32, 32, 32, 32, 32, 32, 32};
  localparam int unsigned NodePtrWidth = 6;
  localparam int unsigned ResultWords = 64;
  localparam int unsigned ResultPtrWidth = 7;
  localparam int unsigned ResultLanes = 1;
  localparam int unsigned NodeLanes = 1;

  // Long-prefix unit
  localparam int unsigned HostSets = 2;
  localparam int unsigned TernaryEntries = 4;

  // Next hops and groups
  localparam int unsigned NexthopCount = 16;
  localparam int unsigned UnderlayGroups = 4;
  localparam int unsigned UnderlayBuckets = 16;
  localparam int unsigned OverlayGroups = 2;
  localparam int unsigned OverlayBuckets = 16;
  localparam int unsigned MemberCount = 4;
  localparam int unsigned GroupLog2Min = 2;
  localparam int unsigned GroupLog2Max = 4;

endpackage
