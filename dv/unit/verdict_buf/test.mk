UNIT_DUT_verdict_buf := bfh_verdict_buf
UNIT_SEEDS_verdict_buf := 1 2 3
