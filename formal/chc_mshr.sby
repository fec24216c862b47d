[tasks]
lines
order
once
wait
wait_table
progress
lemma_model
lemma_fill
lemma_pool
cover

[options]
~cover: mode prove
cover: mode cover
depth 2
progress: depth 19
cover: depth 16

[engines]
lines: smtbmc bitwuzla
order: smtbmc yices
once: smtbmc yices
wait: smtbmc bitwuzla
wait_table: smtbmc bitwuzla
progress: smtbmc yices
lemma_model: smtbmc bitwuzla
lemma_fill: smtbmc yices
lemma_pool: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DCHC_FORMAL -DCHC_NO_SVA -I. --top chc_mshr_formal chc_pkg.sv chc_rr_arb.sv chc_group_arb.sv chc_ram_1r1w.sv chc_mshr_pool.sv chc_mshr_pick.sv chc_mshr.sv chc_mshr_check.sv chc_mshr_formal.sv
prep -top chc_mshr_formal

# properties by requirement
select -set lines t:$check r:FLAVOR=assert %i n:*ProveOneTrackerPerLine %i
select -set order t:$check r:FLAVOR=assert %i n:*ProveRequestAfterWriteback n:*ProveReqNotWaiting n:*ProveHbmRdNotWaiting n:*ProveWaitBeforeIssue %u %u %u %i
select -set once t:$check r:FLAVOR=assert %i n:*ProveReqNamesReadyTracker n:*ProveHbmReadNamesReadyTracker n:*ProveExpectedResponsesTaken n:*ProveHbmDataTaken n:*ProveSingleFillOffer n:*ProveFillOfferReady %u %u %u %u %u %i
select -set wait t:$check r:FLAVOR=assert %i n:*ProvePairWaitMatchesModel n:*ProvePairWaitOnLiveEntry n:*ProveWaitReleasedOnRetire %u %u %i
select -set wait_table t:$check r:FLAVOR=assert %i n:*ProvePairWaitWhileInTable n:*ProvePairTableLines %u %i
select -set progress t:$check r:FLAVOR=assert %i n:*ProveIssueProgressBound %i

# array forms that the pair proofs cover, assumed only
select -set by_pair t:$check r:FLAVOR=assert %i n:*ProveWaitMatchesModel n:*ProveWaitOnLiveEntry n:*ProveWaitWhileInTable n:*LemmaTableLines %u %u %u %i

# supporting lemmas
select -set lemma_pool t:$check r:FLAVOR=assert %i n:*ProveSpareNotInUse n:*ProvePoolPartition n:*ProveSparesDistinct n:*ProveSpareNotFree n:*ProveAllocNamesFreeTracker %u %u %u %u %i
select -set lemma_model t:$check r:FLAVOR=assert %i n:*LemmaCopy n:*LemmaFlags n:*ProveBusyCountMatchesModel n:*ProveSearchMatchesModel n:*ProveListCountBound %u %u %u %u %i
select -set lemma_fill t:$check r:FLAVOR=assert %i @lines @order @once @wait @wait_table @progress @by_pair @lemma_pool @lemma_model %u %u %u %u %u %u %u %u %d

# each task proves its own set and assumes every other property one cycle
# late, which keeps the argument free of circles
lines: select -set goal @lines
order: select -set goal @order
once: select -set goal @once
wait: select -set goal @wait
wait_table: select -set goal @wait_table
progress: select -set goal @progress
lemma_model: select -set goal @lemma_model
lemma_fill: select -set goal @lemma_fill
lemma_pool: select -set goal @lemma_pool
~progress: delete @progress
cover: delete t:$check r:FLAVOR=assert %i
~cover: select -set rest t:$check r:FLAVOR=assert %i @goal %d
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
../rtl/chc_mshr.sv
chc_mshr_check.sv
chc_mshr_formal.sv
