# buffer unit tests, one model per build; KP1 also runs on the event-driven
# simulator because the wide stages sit behind clock gates
TESTS += buf_kp1 buf_kp4
buf_kp1.TOP := kp_buf
buf_kp1.SOURCES := rtl/lib/lib.f rtl/kp_buf/kp_buf.f
buf_kp1.MODULE := test_kp_buf
buf_kp1.PARAMS := NUM_PORTS=1
buf_kp4.TOP := kp_buf
buf_kp4.SOURCES := rtl/lib/lib.f rtl/kp_buf/kp_buf.f
buf_kp4.MODULE := test_kp_buf
buf_kp4.PARAMS := NUM_PORTS=4
