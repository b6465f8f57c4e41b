UNIT_DUT_seq_arb := bfh_seq_arb
UNIT_SEEDS_seq_arb := 1 2 3 4
