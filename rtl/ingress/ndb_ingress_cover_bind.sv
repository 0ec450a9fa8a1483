// Cover point bind for the ingress

bind ndb_ingress ndb_ingress_cover u_ingress_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .evt_valid (ctx.evt_valid),
    .evt_level (ctx.evt_level),
    .evt_status(ctx.evt_status)
);
