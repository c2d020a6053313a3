// Binds the protocol checkers to the gate-level netlist of the top level (make gatesim). The
// netlist has no parameters: the checkers take the Controller configuration, the one the
// netlist is synthesized in (dv/gl/axl_gl_tb_top.sv refuses any other).
bind axl_l2c axl_l2c_checkers #(
    .NumPorts   (axl_pkg::CfgController.NumPorts),
    .PortDataW  (axl_pkg::CfgController.PortDataW),
    .NumMemPorts(axl_pkg::CfgController.NumMemPorts),
    .MemDataW   (axl_pkg::CfgController.MemDataW),
    .CacheBytes (axl_pkg::CfgController.CacheBytes),
    .NumBanks   (axl_pkg::CfgController.NumBanks),
    .NumWays    (axl_pkg::CfgController.NumWays),
    .NumMshr    (axl_pkg::CfgController.NumMshr),
    .NumWb      (axl_pkg::CfgController.NumWb),
    .NumStreams (axl_pkg::CfgController.NumStreams),
    .PfBudget   (axl_pkg::CfgController.PfBudget),
    .NumParts   (axl_pkg::CfgController.NumParts)
) u_chk (.*);
