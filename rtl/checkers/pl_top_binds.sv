// Top-level stream and control port checkers

bind pl_top pl_top_checker u_pl_top_checker (.*);
