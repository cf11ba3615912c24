rtl/kp_link/kp_link_free.v
rtl/kp_link/kp_link_lram.v
rtl/kp_link/kp_link_dram.v
rtl/kp_link/kp_link_head.v
rtl/kp_link/kp_link_port.v
rtl/kp_link/kp_link_roll.v
rtl/kp_link/kp_link_rel.v
rtl/kp_link/kp_link_queue.v
rtl/kp_link/kp_link_walk.v
rtl/kp_link/kp_link.v
