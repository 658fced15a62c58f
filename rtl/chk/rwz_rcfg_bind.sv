// Binds the reconfiguration engine checker.
bind rwz_rcfg rwz_rcfg_chk u_chk (
    .state_q(state_q),
    .*
);
