// Top-level cover point binds

bind pl_top pl_top_cover u_pl_top_cover (
    .*,
    .egress_session_dead(u_egress.session_dead)
);
