// =============================================================================
// vhq_reconf_park_chk.sv
// Parked activation assertions
// =============================================================================

module vhq_reconf_park_chk
  import vhq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    park_route_park,
    input logic                    park_route_valid,
    input logic                    park_route_ready,
    input sub_head_t               park_route_head,
    input logic                    csel_backlog_valid,
    input logic                    park_backlog_drop,
    input logic                    park_backlog_valid,
    input logic      [GROUP_W-1:0] park_backlog_group,
    input logic      [CLASS_W-1:0] park_backlog_cls,
    input logic                    park_reconf_rd_en,
    input logic                    park_loc_rd_valid,
    input logic                    park_mirror_rd_en,
    input logic                    other_mirror_rd_en,
    input logic                    other_reconf_rd_en,
    input sub_cfg_t                config_q
);

  // The router never parks the scan's own activation
  a_own_not_parked :
  assert property (@(posedge clk) disable iff (!rst_n) park_route_valid |-> !park_route_park);

  // An activation names the group of the row it was read from
  a_row_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    park_route_valid |-> (park_route_head.kind == SUB_EV_ACTIVATE) && !park_route_head.shaped &&
        park_route_head.head.valid && (park_route_head.decide.group == config_q.group) &&
        (park_route_head.decide.port == config_q.group[GROUP_W-1-:PORT_W]));

  // Offers hold still until taken
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    park_route_valid && !park_route_ready |=> park_route_valid && $stable(
      park_route_head
  ));

  // The scan ports take one reader a cycle
  a_ports_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (park_mirror_rd_en |-> !other_mirror_rd_en) and (park_loc_rd_valid |-> !other_mirror_rd_en) and
        (park_reconf_rd_en |-> !other_reconf_rd_en));

  // A count change waits for a cycle the class selector leaves free
  a_backlog_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    park_backlog_valid && csel_backlog_valid |=> park_backlog_valid && $stable(
      park_backlog_group
  ) && $stable(
      park_backlog_cls
  ));

  // A held rise is one of the class selector's, and only while parking
  a_hold_parking :
  assert property (@(posedge clk) disable iff (!rst_n)
    park_backlog_drop |-> csel_backlog_valid && park_route_park);

endmodule
