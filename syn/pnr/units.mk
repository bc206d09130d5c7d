# UNITS OF THE LAYOUT
# Every unit is a leaf of the hierarchy, and every module below it is flattened into it.
# The longest layouts come first, so the parallel jobs of make pnr end close together.
PNR_UNITS = ms_cnu bf_core ms_pass bf_control bf_flip_plane axi_mgr ms_seq ms_shell \
  code_table encoder job_engine result_writer regs

PNR_TOP_regs = dgn_regs
PNR_TOP_code_table = dgn_code_table
PNR_TOP_job_engine = dgn_job_engine
PNR_TOP_axi_mgr = dgn_axi_mgr
PNR_TOP_result_writer = dgn_result_writer
PNR_TOP_encoder = dgn_encoder

# Bit-flipping decoder
PNR_TOP_bf_control = dgn_bf_control
PNR_TOP_bf_core = dgn_bf_core
PNR_TOP_bf_flip_plane = dgn_bf_flip_plane

# Min-sum engine
PNR_TOP_ms_shell = dgn_ms_shell
PNR_TOP_ms_seq = dgn_layer_seq
PNR_TOP_ms_pass = dgn_ms_pass
PNR_TOP_ms_cnu = dgn_ms_cnu

# HIERARCHY
# The parents only instantiate and wire their children, and are not laid out. The port
# budget check follows every crossing between units through them.
PNR_PARENTS = dgn_top dgn_bf_decoder dgn_ms_decoder dgn_ms_datapath

PNR_CHILDREN_dgn_top = dgn_regs dgn_code_table dgn_job_engine dgn_axi_mgr dgn_bf_decoder \
  dgn_result_writer dgn_encoder dgn_ms_decoder
PNR_CHILDREN_dgn_bf_decoder = dgn_bf_control dgn_bf_core dgn_bf_flip_plane
PNR_CHILDREN_dgn_ms_decoder = dgn_ms_shell dgn_layer_seq dgn_ms_datapath
PNR_CHILDREN_dgn_ms_datapath = dgn_ms_pass dgn_ms_cnu
