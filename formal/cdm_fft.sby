[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8
timeout 270

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS cdm_pkg.sv cdm_ram_sp.sv cdm_fft_pkg.sv cdm_fft_twiddle_rom.sv cdm_fft_twiddle.sv cdm_fft_butterfly.sv cdm_fft_engine.sv cdm_fft_readout.sv cdm_fft_ir.sv cdm_fft.sv cdm_fft_prove.sv --top cdm_fft_prove
prep -top cdm_fft_prove
flatten
cutpoint w:dut.engine_busy w:dut.engine_done w:dut.engine_en w:dut.engine_we w:dut.readout_busy w:dut.readout_done w:dut.readout_en w:dut.ir_start w:dut.ir_transform
opt_clean

[files]
../rtl/cdm_pkg.sv
../rtl/common/cdm_ram_sp.sv
../rtl/fft/cdm_fft_pkg.sv
../rtl/fft/cdm_fft_twiddle_rom.sv
../rtl/fft/cdm_fft_twiddle.sv
../rtl/fft/cdm_fft_butterfly.sv
../rtl/fft/cdm_fft_engine.sv
../rtl/fft/cdm_fft_readout.sv
../rtl/fft/cdm_fft_ir.sv
../rtl/fft/cdm_fft.sv
cdm_fft_prove.sv
