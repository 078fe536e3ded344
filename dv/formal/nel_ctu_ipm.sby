[tasks]
prove
induct
cover

[options]
prove: mode prove
induct: mode prove
induct: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
induct: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I . nel_ctu_ipm.v nel_ctu_ipm_chk.sv nel_ctu_ipm_formal.sv --top nel_ctu_ipm_formal
prep -top nel_ctu_ipm_formal
# Take the parent's hold of the CU geometry as given, and check from the first cycle after reset
chformal -assert2assume c:*.a_geometry_held
chformal -assert -skip 1

[files]
../../rtl/include/nel_defs.vh
../../rtl/eng/nel_ctu_ipm.v
../checkers/nel_ctu_ipm_chk.sv
nel_ctu_ipm_formal.sv
