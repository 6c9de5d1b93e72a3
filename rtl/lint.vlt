`verilator_config

// The packages hold the whole register map and every shared constant, so a build
// uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Chain and tone indices keep their full width in every build. In the small build
// (one chain, FFT_LOG2_MAX = 7) their upper bits are always zero, so one-entry
// arrays are indexed by a wider value and the top index bits go unused.
lint_off -rule WIDTHTRUNC -file "*rtl/est/fgr_est.sv" -match "*requires 1 bit index*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pilot/fgr_pilot.sv" -match "*'tone_wide'*"

// The tone-kind test of a schedule entry reads only its kind fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/eq/fgr_eq.sv" -match "*'entry'*"
