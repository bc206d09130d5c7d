+define+TB_WINDOW=8
-f dv/unit/layer_seq/tb_layer_seq.f
