// top_vifs: the virtual interfaces of tb_top, set by the test bench before the test starts.
class top_vifs;
  static virtual top_ctrl_if  ctrl;
  static virtual dl_axi_if    mst;
  static virtual dl_axi_if    slv;
  static virtual dl_apb_if    apb;
  static virtual top_trace_if trace[dl_pkg::MaxCores];
  static virtual top_unit_if  unit_if;
endclass
