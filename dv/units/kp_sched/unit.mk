TESTS += sched_kp1 sched_kp4

sched_kp1.TOP := kp_sched
sched_kp1.SOURCES := rtl/lib/lib.f rtl/kp_sched/kp_sched.f
sched_kp1.MODULE := test_kp_sched test_kp_sched_telem
sched_kp1.PARAMS := NUM_PORTS=1

sched_kp4.TOP := kp_sched
sched_kp4.SOURCES := rtl/lib/lib.f rtl/kp_sched/kp_sched.f
sched_kp4.MODULE := test_kp_sched test_kp_sched_telem
sched_kp4.PARAMS := NUM_PORTS=4

TESTS += sched_depth_kp1 sched_depth_kp4

sched_depth_kp1.TOP := kp_sched_depth
sched_depth_kp1.SOURCES := rtl/lib/lib.f rtl/kp_sched/kp_sched.f
sched_depth_kp1.MODULE := test_kp_sched_depth
sched_depth_kp1.PARAMS := NUM_PORTS=1

sched_depth_kp4.TOP := kp_sched_depth
sched_depth_kp4.SOURCES := rtl/lib/lib.f rtl/kp_sched/kp_sched.f
sched_depth_kp4.MODULE := test_kp_sched_depth
sched_depth_kp4.PARAMS := NUM_PORTS=4
