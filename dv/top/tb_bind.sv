// Checkers whose own files carry no bind, and the scoreboard
bind dvk_cpr dvk_cpr_sva #(.SPC(SPC)) u_cpr_sva (.*);
bind dvk_foe dvk_foe_sva #(.SPC(SPC)) u_foe_sva (.*);

// reference model beside the design, idle unless +model= is given
bind dvk_top tb_score #(
    .SPC(SPC),
    .NFFT(NFFT),
    .CDC_EN(CDC_EN),
    .QAM64_EN(QAM64_EN),
    .SNAP_EN(SNAP_EN)
) u_score (.*);
