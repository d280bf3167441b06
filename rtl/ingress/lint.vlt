`verilator_config

// The arbiter takes the whole configuration and reads only the port weights and cancel buckets.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/pl_arbiter.sv" -match "*'cfg'*"

// Credit, token and admission counts are read only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/pl_arbiter.sv" -match "*'credit_free'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/pl_arbiter.sv" -match "*'bucket_tokens'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/pl_arbiter.sv" -match "*'admission_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/pl_arbiter.sv" -match "*'admission_count'*"

// Only the two top bits of the tag difference decide the clamp.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/pl_arb_tags.sv" -match "*'behind'*"

// Response stamps take the low 32 bits of the time of day.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/pl_framer.sv" -match "*'tod'*"
