bind lgn_pwr_ctrl lgn_pwr_ctrl_chk u_chk (
    .*,
    .state(3'(state)),
    .idle_hyst(cfg.cfg.idle_hyst)
);
