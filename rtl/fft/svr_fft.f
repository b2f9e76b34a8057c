rtl/fft/svr_fft_twiddle_rom.sv
rtl/fft/svr_fft_cmul.sv
rtl/fft/svr_fft_delay.sv
rtl/fft/svr_fft_stage.sv
rtl/fft/svr_fft_rotator.sv
rtl/fft/svr_fft.sv
