// Gorget-RAT netlist port widths

// Icarus cannot read grt_pkg, so the widths of the flat netlist ports are worked out here from
// the field widths of the port structs. grt_gls_rename checks every one against grt_pkg.
package grt_gls_pkg;

  // Build selection
`ifdef GRT_VECTOR
  localparam int unsigned NumDomains = 3;
  localparam int unsigned NumSources = 4;
`else
  localparam int unsigned NumDomains = 2;
  localparam int unsigned NumSources = 3;
`endif
`ifdef GRT_SMALL
  localparam int unsigned ArchRegs = 8;
  localparam int unsigned TagBits = 4;
  localparam int unsigned IntTags = 16;
`else
  localparam int unsigned ArchRegs = 32;
  localparam int unsigned TagBits = 8;
  localparam int unsigned IntTags = 224;
`endif

  // Group and port counts
  localparam int unsigned DecodeWidth = 6;
  localparam int unsigned RetireWidth = 8;
  localparam int unsigned WalkWidth = 8;
  localparam int unsigned WakeupWidth = 6;
  localparam int unsigned ResolveWidth = 2;

  // Field widths
  localparam int unsigned RegBits = 5;
  localparam int unsigned DomainBits = 2;
  localparam int unsigned BranchBits = 2;
  localparam int unsigned CheckpointBits = 3;

  // Struct widths
  localparam int unsigned OperandBits = 1 + DomainBits + RegBits;
  localparam int unsigned DecodeUopBits = 1 + BranchBits + 1 + 1 + (1 + NumSources) * OperandBits;
  localparam int unsigned SrcOutBits = 1 + DomainBits + TagBits + 1;
  localparam int unsigned DestOutBits = 1 + DomainBits + RegBits + 2 * TagBits;
  localparam int unsigned RenameUopBits = 4 + CheckpointBits + DestOutBits + NumSources * SrcOutBits;
  localparam int unsigned RobEntryBits = 3 + CheckpointBits + DestOutBits;
  localparam int unsigned WakeupBits = 1 + TagBits;
  localparam int unsigned CheckpointRefBits = 1 + CheckpointBits;
  localparam int unsigned RedirectBits = 2 + CheckpointBits;

  // Port widths
  localparam int unsigned DecodePortBits = DecodeWidth * DecodeUopBits;
  localparam int unsigned DispatchPortBits = DecodeWidth * RenameUopBits;
  localparam int unsigned WakeupPortBits = NumDomains * WakeupWidth * WakeupBits;
  localparam int unsigned ResolvePortBits = ResolveWidth * CheckpointRefBits;
  localparam int unsigned RetirePortBits = RetireWidth * RobEntryBits;
  localparam int unsigned WalkPortBits = WalkWidth * RobEntryBits;

endpackage
