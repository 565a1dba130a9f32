package acb_env_pkg;
  import acb_pkg::*;

  `include "acb_env_cfg.svh"
  `include "acb_env_util.svh"
  `include "acb_route_model.svh"
`ifdef ACB_COVERAGE
  `include "acb_coverage.svh"
`endif
  `include "acb_ord_ref.svh"
  `include "acb_scoreboard.svh"
  `include "acb_die_port.svh"
  `include "acb_die.svh"
  `include "acb_home_node.svh"
  `include "acb_caching_domain.svh"
  `include "acb_ord_source.svh"
  `include "acb_link_model.svh"
  `include "acb_apb_master.svh"
  `include "acb_env.svh"
endpackage
