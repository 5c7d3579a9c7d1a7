# Blocks hardened as macros. A shared block does not depend on the build and
# is hardened once for both.
ADL_SHARED_BLOCKS = adl_tag adl_pipe adl_data adl_miss_wb
ADL_BUILD_BLOCKS = adl_miss_fill adl_snoop
ADL_SIG_BLOCKS = adl_sig

# instances in adl_l1
ADL_INSTANCE_adl_tag = u_tag
ADL_INSTANCE_adl_pipe = u_pipe
ADL_INSTANCE_adl_data = u_data
ADL_INSTANCE_adl_miss_wb = u_miss/u_wb
ADL_INSTANCE_adl_miss_fill = u_miss/u_fill
ADL_INSTANCE_adl_snoop = u_snoop
ADL_INSTANCE_adl_sig = gen_sig.u_sig

# units whose size synthesis reports
ADL_UNITS = u_pipe u_tag u_data u_miss u_snoop u_txc u_regs gen_sig.u_sig
