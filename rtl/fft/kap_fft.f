+incdir+rtl/include
rtl/fft/kap_fft_twiddle_rom.v
rtl/fft/kap_fft_tap.v
rtl/fft/kap_fft_bf.v
rtl/fft/kap_fft_scale.v
rtl/fft/kap_fft_rot.v
rtl/fft/kap_fft_mul.v
rtl/fft/kap_fft_twiddle.v
rtl/fft/kap_fft.v
