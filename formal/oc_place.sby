# =============================================================================
# oc_place.sby : placer exclusivity proofs at reduced sizes
# =============================================================================
# grid and groups are unbounded proofs by k-induction. grid holds one search
# group with three classes on four carriers. groups holds two search groups
# over 40 units, which is not a power of two, like the full 320. cover
# searches to a bounded depth for the cover points at the groups sizes.

[tasks]
grid
groups
cover

[options]
grid: mode prove
grid: depth 8
groups: mode prove
groups: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
grid: read_slang -G Carriers=4 -G Units=16 -G Rows=4 -G Classes=3 oc_pkg.sv oc_burst_if.sv oc_planwr_if.sv oc_plan_ctrl_if.sv oc_tables_if.sv oc_ram_1rw.sv oc_place_prio.sv oc_place_setup.sv oc_place_timeline.sv oc_place_search.sv oc_place_occ.sv oc_place.sv oc_place_fv.sv --top oc_place_fv
groups: read_slang -G Carriers=2 -G Units=40 -G Rows=2 -G Classes=2 oc_pkg.sv oc_burst_if.sv oc_planwr_if.sv oc_plan_ctrl_if.sv oc_tables_if.sv oc_ram_1rw.sv oc_place_prio.sv oc_place_setup.sv oc_place_timeline.sv oc_place_search.sv oc_place_occ.sv oc_place.sv oc_place_fv.sv --top oc_place_fv
cover: read_slang -G Carriers=2 -G Units=40 -G Rows=2 -G Classes=2 oc_pkg.sv oc_burst_if.sv oc_planwr_if.sv oc_plan_ctrl_if.sv oc_tables_if.sv oc_ram_1rw.sv oc_place_prio.sv oc_place_setup.sv oc_place_timeline.sv oc_place_search.sv oc_place_occ.sv oc_place.sv oc_place_fv.sv --top oc_place_fv
prep -top oc_place_fv

[files]
../rtl/oc_pkg.sv
../rtl/oc_burst_if.sv
../rtl/oc_planwr_if.sv
../rtl/oc_plan_ctrl_if.sv
../rtl/oc_tables_if.sv
../rtl/oc_ram_1rw.sv
../rtl/oc_place_prio.sv
../rtl/oc_place_setup.sv
../rtl/oc_place_timeline.sv
../rtl/oc_place_search.sv
../rtl/oc_place_occ.sv
../rtl/oc_place.sv
oc_place_fv.sv
