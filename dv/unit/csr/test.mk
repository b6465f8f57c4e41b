UNIT_DUT_csr := bfh_csr
UNIT_SEEDS_csr := 1 2 3
