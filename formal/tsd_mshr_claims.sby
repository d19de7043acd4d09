[tasks]
waiters_full
claims
free
returns
waiters
reach
idle

[options]
free: mode prove
free: depth 4
returns: mode prove
returns: depth 4
waiters: mode prove
waiters_full: mode prove
waiters_full: depth 4
claims: mode prove
claims: depth 8
waiters: depth 8
idle: mode prove
idle: depth 2
reach: mode cover
reach: depth 24
reach: vcd off
multiclock off

[engines]
smtbmc bitwuzla

[script]
free: read_slang -f files.f --top tsd_mshr_claims_formal
returns: read_slang -G HolderReturns=1 -G StayGap=8 -f files.f --top tsd_mshr_claims_formal
waiters: read_slang -G CheckInstalls=0 -f files.f --top tsd_mshr_claims_formal
waiters_full: read_slang -G CheckInstalls=0 -G CheckClaims=0 -G ActiveQueue=16 -G ActiveSb=8 -f files.f --top tsd_mshr_claims_formal
claims: read_slang -G CheckInstalls=0 -f files.f --top tsd_mshr_claims_formal
reach: read_slang -G HolderReturns=1 -G StayGap=8 -f files.f --top tsd_mshr_claims_formal
idle: read_slang -f files.f --top tsd_mshr_claims_idle_formal
~idle: prep -top tsd_mshr_claims_formal
idle: prep -top tsd_mshr_claims_idle_formal

[file files.f]
tsd_pkg.sv
tsd_l1_pkg.sv
tsd_pipe_pkg.sv
tsd_mshr_claims.sv
tsd_mshr_waiters.sv
tsd_mshr_claims_formal.sv
tsd_mshr_claims_idle_formal.sv

[files]
rtl/tsd_pkg.sv
rtl/l1/tsd_l1_pkg.sv
rtl/l1/tsd_pipe_pkg.sv
rtl/l1/tsd_mshr_claims.sv
rtl/l1/tsd_mshr_waiters.sv
formal/tsd_mshr_claims_formal.sv
formal/tsd_mshr_claims_idle_formal.sv
