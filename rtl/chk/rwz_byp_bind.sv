// Checker of the bypass unit, bound into its instance.
bind rwz_byp rwz_byp_chk u_chk (.*);
