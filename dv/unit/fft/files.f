rtl/lib/fgr_ram_2p.sv
rtl/lib/fgr_cmult.sv
rtl/fft/fgr_fft_twiddle.sv
rtl/fft/fgr_fft_tw.sv
rtl/fft/fgr_fft_bf.sv
rtl/fft/fgr_fft_tbuf.sv
rtl/fft/fgr_fft.sv
