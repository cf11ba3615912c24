rtl/kp_buf/kp_buf_fifo.v
rtl/kp_buf/kp_buf_wr.v
rtl/kp_buf/kp_buf_rd.v
rtl/kp_buf/kp_buf_out.v
rtl/kp_buf/kp_buf_sleep.v
rtl/kp_buf/kp_buf.v
