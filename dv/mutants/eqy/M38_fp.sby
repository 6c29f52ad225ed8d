# M38 on the FP file, whose banks are smaller and which has fewer
# writeback ports. The miter and its start are those of M38.sby.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I gold/small --top alp_pwrmgr_file -G IS_FP=1 gold/core/alp_pwrmgr_file.v gold/core/alp_pwrmgr_bank.v gold/core/alp_sync.v
prep -flatten -top alp_pwrmgr_file
rename alp_pwrmgr_file gold
design -stash gold
read_slang -I gate/small --top alp_pwrmgr_file -G IS_FP=1 gate/core/alp_pwrmgr_file.v gate/core/alp_pwrmgr_bank.v gate/core/alp_sync.v
prep -flatten -top alp_pwrmgr_file
rename alp_pwrmgr_file gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
async2sync
dffunmap
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
select -assert-none t:$dff %co:+[Q] w:* %i a:init %d
opt_clean
prep -top miter

[files]
gold
gate
