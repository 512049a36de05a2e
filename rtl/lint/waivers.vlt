// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================
`verilator_config

// The SECDED column function is included by both the encoder and the decoder,
// and the decoder instantiates the encoder. Once the encoder is inlined the two
// identical copies meet in one scope, which Verilator reports as hidden.
lint_off -rule VARHIDDEN -file "*rtl/common/thb_secded_columns.vh" -match "*secded_data_columns*"
