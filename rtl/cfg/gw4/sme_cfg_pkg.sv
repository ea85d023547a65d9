// Build configuration: gw4, full size
package sme_cfg_pkg;

  localparam bit DualStack = 1'b0;
  localparam int unsigned AddrWidth = 32;

  // classifier tables
  localparam int unsigned BankRows = 256;
  localparam int unsigned NumPolicies = 4096;

  // SA tables
  localparam int unsigned NumSas = 16384;
  localparam int unsigned SadRows = 2048;

endpackage
