// Checker binds for the FFT engines

bind kap_fft kap_fft_chk #(
    .HAS_SHORT(HAS_SHORT)
) u_kap_fft_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .fft_in_valid(fft_in_valid),
    .fft_in_first(fft_in_first),
    .fft_in_short(fft_in_short),
    .fft_out_valid(fft_out_valid),
    .fft_out_first(fft_out_first),
    .fft_out_short(fft_out_short),
    .fft_out_index(fft_out_index),
    .fft_sat(fft_sat),
    .fft_sat_clear(fft_sat_clear),
    .desc_write(in_first_q),
    .desc_wr_ptr(desc_wr_ptr),
    .desc_valid(desc_valid)
);
