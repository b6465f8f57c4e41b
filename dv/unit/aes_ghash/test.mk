UNIT_DUT_aes_ghash := bfh_ghash
UNIT_SEEDS_aes_ghash := 1 2
