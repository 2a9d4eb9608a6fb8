`verilator_config
// only the RTL is measured; the cover properties of the bound checkers are counted on their own
coverage_off -file "dv/*"

// exclusions, each with its reason

// The SECDED parity masks are localparams built by constant functions, which run only during
// elaboration. Their statements still receive line and branch points that no simulation can reach.
// The encoder and decoder logic itself is continuous assignments, which carry no line points.
coverage_off -file "rtl/common/vhn_secded_enc.v" -lines 15-41
coverage_off -file "rtl/common/vhn_secded_dec.v" -lines 21-47
