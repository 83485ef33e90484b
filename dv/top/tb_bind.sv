// Unit checkers whose own files carry no bind
bind dvk_cpr dvk_cpr_sva #(.SPC(SPC)) u_cpr_sva (.*);
bind dvk_foe dvk_foe_sva #(.SPC(SPC)) u_foe_sva (.*);
