rtl/sts_feed/cuwb_sts_feed_fifo.sv
rtl/sts_feed/cuwb_sts_feed.sv
