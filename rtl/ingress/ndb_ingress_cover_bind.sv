// Cover point bind for the ingress

bind ndb_ingress ndb_ingress_cover u_ingress_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .open_valid(ctx.open_valid),
    .open_ctx  (ctx.open_ctx),
    .evt_valid (ctx.evt_valid),
    .evt_ctx   (ctx.evt_ctx),
    .evt_level (ctx.evt_level),
    .evt_status(ctx.evt_status),
    .evt_erased(ctx.evt_erased)
);
