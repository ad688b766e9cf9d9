# Top-level runs of dh_tb_sw_path.c
TOP_TESTS += test-tb-stale-sample test-tb-stale-post

.PHONY: test-tb-stale-sample test-tb-stale-post

# STALE SAMPLES AND LOOP POSTS
# 48 software restarts of channel 2, each 8 cycles later in the frame than
# the last, compared point by point with channel 6 cold-started on the same
# transmitter
test-tb-stale-sample: $(TB_SRRC_SET)
	@$(call tb_run,stale_sample,107,+test=stale_sample +path_probe +path_tokens +trace_eq +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=2400000 $(TB_TRACE_ARGS))

# The same with the timing and carrier loops of both channels closed
test-tb-stale-post: $(TB_SRRC_SET)
	@$(call tb_run,stale_post,109,+test=stale_post +path_probe +path_tokens +trace_eq +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=2400000 $(TB_TRACE_ARGS))
