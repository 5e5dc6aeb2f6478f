rtl/common/aa_mac_phase.v
rtl/common/aa_mac_sum.v
rtl/common/aa_mac_pick.v
rtl/common/aa_mac_array.v
rtl/l1/aa_l1.v
