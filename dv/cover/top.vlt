`verilator_config

// Leave out of the top-level models the files whose generate loops and
// unrolled subset loops carry a coverage point per generator or subset. With
// them the instrumented test-size model was 128 MB of C++ in 204 files,
// against 35 MB in 41 without coverage. Their lines and branches are counted
// from their own unit benches (score engine, selector, and the collector for
// the hash set and RAM wrapper).
coverage_off -file "*/rtl/bol_score_engine.v"
coverage_off -file "*/rtl/bol_selector.v"
coverage_off -file "*/rtl/bol_hash_set.v"
coverage_off -file "*/rtl/bol_ram_sp.v"
