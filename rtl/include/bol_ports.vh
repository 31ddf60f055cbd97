// ============================================================================
// bol_ports.vh : widths of the wide port buses
// ============================================================================
// Included ahead of the module, because a port list cannot see the
// localparams of the module body. The top level checks every width against
// its definition in bol_defs.vh or bol_regs.vh.
`ifndef BOL_PORTS_VH
`define BOL_PORTS_VH

`define BOL_TAG_W   185                  // job tag, JT_W
`define BOL_CFG_W   384                  // configuration bank, CFG_W
`define BOL_BANKS_W (2 * `BOL_CFG_W)     // both configuration banks
`define BOL_CTL_W   1024                 // control vector, CTL_W
`define BOL_GIC_W   157                  // guard correlation beat, GIC_W

`endif
