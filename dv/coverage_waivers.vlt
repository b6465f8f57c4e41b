`verilator_config

// The S-box is a generated constant table whose 256 case items are data, not
// control. The AES vectors check every entry against an independent cipher,
// and counting the items in each S-box instance makes the AES builds several
// times larger.
coverage_off -file "*/bfh_aes_sbox.sv"
