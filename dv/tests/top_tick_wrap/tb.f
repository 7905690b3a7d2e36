// Top-level testbench with receiver time starting 200 blocks before the 48-bit wrap
+define+LFG_TB_WRAP_BLOCKS=200
-f dv/tb/top_tb.f
