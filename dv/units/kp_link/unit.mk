LINK_SOURCES := rtl/lib/lib.f rtl/kp_link/kp_link.f

TESTS += link_kp1 link_kp4 link_kp1_full

link_kp1.TOP := kp_link
link_kp1.SOURCES := $(LINK_SOURCES)
link_kp1.MODULE := test_link
link_kp1.PARAMS := NUM_PORTS=1 ROWS=64

link_kp4.TOP := kp_link
link_kp4.SOURCES := $(LINK_SOURCES)
link_kp4.MODULE := test_link
link_kp4.PARAMS := NUM_PORTS=4 ROWS=64

link_kp1_full.TOP := kp_link
link_kp1_full.SOURCES := $(LINK_SOURCES)
link_kp1_full.MODULE := test_link
link_kp1_full.PARAMS := NUM_PORTS=1
