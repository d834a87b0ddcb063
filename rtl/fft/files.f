rtl/fft/cdm_fft_pkg.sv
rtl/fft/cdm_fft_twiddle_rom.sv
rtl/fft/cdm_fft_twiddle.sv
rtl/fft/cdm_fft_butterfly.sv
rtl/fft/cdm_fft_engine.sv
rtl/fft/cdm_fft_readout.sv
rtl/fft/cdm_fft_ir.sv
rtl/fft/cdm_fft.sv
