`verilator_config

// Instrument the RTL only. The coverage report counts rtl/ alone, and line and
// expression points in the checkers and testbenches make the builds several
// times larger and the tests slower. Cover points of the checkers are kept.
coverage_off -file "dv/*"
