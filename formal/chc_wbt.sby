[tasks]
lines
once
drain
progress
lemma_model
lemma_victims
lemma_pipes
lemma_state
cover

[options]
~cover: mode prove
cover: mode cover
depth 2
drain: depth 7
progress: depth 28
cover: depth 16

[engines]
lines: smtbmc yices
once: smtbmc yices
drain: smtbmc yices
progress: smtbmc bitwuzla
lemma_model: smtbmc bitwuzla
lemma_victims: smtbmc yices
lemma_pipes: smtbmc yices
lemma_state: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DCHC_FORMAL -DCHC_NO_SVA -I. --top chc_wbt_formal chc_pkg.sv chc_rr_arb.sv chc_group_arb.sv chc_ram_1r1w.sv chc_mshr_pool.sv chc_mshr_pick.sv chc_wbt_outq.sv chc_wbt.sv chc_wbt_check.sv chc_wbt_formal.sv
prep -top chc_wbt_formal

# properties by requirement
select -set lines t:$check r:FLAVOR=assert %i n:*ProveOneEntryPerLine n:*ProveSearchSkipsRetiring %u %i
select -set once t:$check r:FLAVOR=assert %i n:*ProveRetireOnAck n:*ProveRetireIssued n:*ProveReqNamesUnsentEntry n:*ProveHbmWriteNamesUnsentEntry n:*ProveReqNothingLost n:*ProveHbmNothingLost n:*LemmaIssueSlots %u %u %u %u %u %u %i
select -set drain t:$check r:FLAVOR=assert %i n:*ProveVictimDrainBound %i
select -set progress t:$check r:FLAVOR=assert %i n:*ProveIssueProgressBound %i

# supporting lemmas
select -set lemma_model t:$check r:FLAVOR=assert %i n:*LemmaCopy n:*LemmaHome n:*ProveBusyCountMatchesModel n:*ProveSearchMatchesModel n:*ProveAllocNamesFreeEntry n:*ProveSpareNotInUse n:*ProvePoolPartition n:*ProveSparesDistinct n:*ProveSpareNotFree %u %u %u %u %u %u %u %u %i
select -set lemma_victims t:$check r:FLAVOR=assert %i n:*LemmaVictims n:*LemmaVictimPath n:*LemmaTableData %u %u %i
select -set lemma_pipes t:$check r:FLAVOR=assert %i n:*LemmaReqPipe n:*LemmaHbmPipe %u %i
select -set lemma_state t:$check r:FLAVOR=assert %i @lines @once @drain @progress @lemma_model @lemma_victims @lemma_pipes %u %u %u %u %u %u %d

# each task proves its own set and assumes every other property one cycle
# late, which keeps the argument free of circles
lines: select -set goal @lines
once: select -set goal @once
drain: select -set goal @drain
progress: select -set goal @progress
lemma_model: select -set goal @lemma_model
lemma_victims: select -set goal @lemma_victims
lemma_pipes: select -set goal @lemma_pipes
lemma_state: select -set goal @lemma_state
~drain: delete @drain
~progress: delete @progress
cover: delete t:$check r:FLAVOR=assert %i
~cover: select -set rest t:$check r:FLAVOR=assert %i @goal %d
# line data does not steer issue, so the progress proof takes it as free
# values, which only adds behaviour and shortens the proof
progress: cutpoint c:*u_data.g_flops.mem_q c:*victim_data_q* c:*u_data.g_flops.rd_data_q
async2sync
~cover: chformal -assert2assume @rest
~cover: chformal -delay 1 @rest

[files]
../rtl/chc_assert.svh
../rtl/chc_pkg.sv
../rtl/chc_rr_arb.sv
../rtl/chc_group_arb.sv
../rtl/chc_ram_1r1w.sv
../rtl/chc_mshr_pool.sv
../rtl/chc_mshr_pick.sv
../rtl/chc_wbt_outq.sv
../rtl/chc_wbt.sv
chc_wbt_check.sv
chc_wbt_formal.sv
