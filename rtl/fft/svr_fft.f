svr_fft_twiddle_rom.sv
svr_fft_cmul.sv
svr_fft_delay.sv
svr_fft_stage.sv
svr_fft_rotator.sv
svr_fft.sv
