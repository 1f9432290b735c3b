read_slang -DSYNTHESIS rtl/ovf_fma_mul.sv rtl/ovf_fma_lzc.sv rtl/ovf_fma.sv --top ovf_fma
synth -top ovf_fma -flatten -run begin:fine
techmap -map +/techmap.v -map +/choices/kogge-stone.v
synth -top ovf_fma -noabc -run fine:
stat
ltp -noff w:s1_* %ci1 %ci1 %cie*
ltp -noff w:s2_* %ci1 %ci1 %cie*
ltp -noff w:s3_* %ci1 %ci1 %cie*
ltp -noff w:result_o w:flags_o %ci1 %ci1 %cie*
