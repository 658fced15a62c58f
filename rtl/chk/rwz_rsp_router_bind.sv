// Attaches the response router checker to the router.
bind rwz_rsp_router rwz_rsp_router_chk u_chk (.*);
