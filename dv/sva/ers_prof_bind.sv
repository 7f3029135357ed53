// ers_prof_bind: binds ers_prof_chk into every ers_prof instance.
bind ers_prof ers_prof_chk #(
    .P(P),
    .T_MAX(T_MAX),
    .N_PROFILES(N_PROFILES)
) u_ers_prof_chk (
    .clk(clk),
    .rst(rst),
    .req(bus.req),
    .ack(bus.ack),
    .err(bus.err),
    .err_locked(err_locked),
    .err_bad(err_bad),
    .acq_valid(prof.acq_valid),
    .acq_prof(prof.acq_prof),
    .rel_valid(prof.rel_valid),
    .rel_prof(prof.rel_prof),
    .use_cnt(use_q),
    .pend(pend_q),
    .state(state_q),
    .cfg(cfg_q),
    .nk(nk_q),
    .cw_bytes(cw_bytes_q),
    .syn_scale0(syn_scale0_q),
    .chien_off(chien_off_q),
    .forney0(forney0_q),
    .gen(gen_q)
);
