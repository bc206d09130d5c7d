# UNITS OF THE LAYOUT
# Each unit is a top module with the children that are laid out apart kept as black boxes.
# Every other module below it is flattened into it.
# The longest layouts come first, so the parallel jobs of make pnr end close together.
PNR_UNITS = ms_cnu bf_core ms_datapath bf_decoder bf_flip_plane axi_mgr ms_seq ms_decoder \
  code_table encoder job_engine result_writer regs top

PNR_TOP_top = dgn_top
PNR_BOXES_top = dgn_regs dgn_code_table dgn_job_engine dgn_axi_mgr dgn_bf_decoder \
  dgn_result_writer dgn_encoder dgn_ms_decoder

PNR_TOP_regs = dgn_regs
PNR_TOP_code_table = dgn_code_table
PNR_TOP_job_engine = dgn_job_engine
PNR_TOP_axi_mgr = dgn_axi_mgr
PNR_TOP_result_writer = dgn_result_writer
PNR_TOP_encoder = dgn_encoder

# Bit-flipping decoder
PNR_TOP_bf_decoder = dgn_bf_decoder
PNR_BOXES_bf_decoder = dgn_bf_core dgn_bf_flip_plane
PNR_TOP_bf_core = dgn_bf_core
PNR_TOP_bf_flip_plane = dgn_bf_flip_plane

# Min-sum engine
PNR_TOP_ms_decoder = dgn_ms_decoder
PNR_BOXES_ms_decoder = dgn_layer_seq dgn_ms_datapath
PNR_TOP_ms_seq = dgn_layer_seq
PNR_TOP_ms_datapath = dgn_ms_datapath
PNR_BOXES_ms_datapath = dgn_ms_cnu
PNR_TOP_ms_cnu = dgn_ms_cnu
