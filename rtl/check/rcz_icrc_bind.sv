// ICRC checker binding

bind rcz_icrc rcz_icrc_chk #(
    .LATENCY(ICRC_LATENCY)
) u_icrc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_valid(frame_valid),
    .frame_keep (frame_keep),
    .frame_first(frame_first),
    .frame_last (frame_last),
    .icrc_valid (icrc_valid),
    .icrc_value (icrc_value),
    .icrc_match (icrc_match)
);
