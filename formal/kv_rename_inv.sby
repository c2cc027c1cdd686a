[tasks]
prove: plain
split_snapshot: split
split_rest: split
names: bmc full plain
classes: bmc full plain
names_narrow: bmc names narrow
classes_narrow: bmc classes narrow
classes_narrow_deep: bmc classes narrow
names_narrow_quiet: bmc names quiet
reach: plain
reach_narrow: narrow

[options]
prove: mode prove
prove: depth 1
split: mode prove
split: depth 1
bmc: mode bmc
full: depth 5
names_narrow: depth 7
classes_narrow: depth 6
classes_narrow_deep: depth 7
names_narrow_quiet: depth 8
reach: mode cover
reach: depth 9
reach_narrow: mode cover
reach_narrow: depth 7
timeout 3600

[engines]
prove: smtbmc yices
split: smtbmc yices
bmc: smtbmc bitwuzla
reach: smtbmc bitwuzla
reach_narrow: smtbmc bitwuzla

[script]
split: read_slang -D KV_CFG_FORMAL -D KV_FORMAL_SPLIT --top kv_formal_rename kv_pkg.sv kv_cfg_if.sv kv_flush_if.sv kv_ts_if.sv kv_ds_if.sv kv_fl_if.sv kv_ckpt_if.sv kv_map_if.sv kv_commit_if.sv kv_commit_stage.sv kv_ram_mp.sv kv_map_cam.sv kv_rename.sv kv_checkpoint_store.sv kv_free_list.sv kv_formal_rename.sv
plain: read_slang -D KV_CFG_FORMAL --top kv_formal_rename kv_pkg.sv kv_cfg_if.sv kv_flush_if.sv kv_ts_if.sv kv_ds_if.sv kv_fl_if.sv kv_ckpt_if.sv kv_map_if.sv kv_commit_if.sv kv_commit_stage.sv kv_ram_mp.sv kv_map_cam.sv kv_rename.sv kv_checkpoint_store.sv kv_free_list.sv kv_formal_rename.sv
quiet: read_slang -D KV_CFG_FORMAL -D KV_FORMAL_QUIET_FIRST -G GROUP_SLOTS=2 --top kv_formal_rename kv_pkg.sv kv_cfg_if.sv kv_flush_if.sv kv_ts_if.sv kv_ds_if.sv kv_fl_if.sv kv_ckpt_if.sv kv_map_if.sv kv_commit_if.sv kv_commit_stage.sv kv_ram_mp.sv kv_map_cam.sv kv_rename.sv kv_checkpoint_store.sv kv_free_list.sv kv_formal_rename.sv
narrow: read_slang -D KV_CFG_FORMAL -G GROUP_SLOTS=2 --top kv_formal_rename kv_pkg.sv kv_cfg_if.sv kv_flush_if.sv kv_ts_if.sv kv_ds_if.sv kv_fl_if.sv kv_ckpt_if.sv kv_map_if.sv kv_commit_if.sv kv_commit_stage.sv kv_ram_mp.sv kv_map_cam.sv kv_rename.sv kv_checkpoint_store.sv kv_free_list.sv kv_formal_rename.sv
prep -top kv_formal_rename
names: chformal -assert -remove t:$check kv_formal_rename/*a_name_* kv_formal_rename/*a_release_* %u %d
classes: chformal -assert -remove t:$check kv_formal_rename/*a_free_* kv_formal_rename/*a_mapped_* kv_formal_rename/*a_classified* kv_formal_rename/*a_awaiting_* kv_formal_rename/*a_ds_order* kv_formal_rename/*pop_in_queue* %u %u %u %u %u %d
reach: chformal -assert -remove
reach_narrow: chformal -assert -remove
reach_narrow: chformal -cover -remove t:$check kv_formal_rename/*c_wrap_commit* kv_formal_rename/*c_wrap_restore* kv_formal_rename/*c_wrap_flush* %u %u %d
split_snapshot: chformal -assert -remove t:$check kv_formal_rename/*a_snapshot* %d
split_rest: chformal -assert -remove kv_formal_rename/*a_snapshot*

[files]
../rtl/kv_pkg.sv
../rtl/kv_cfg_if.sv
../rtl/kv_flush_if.sv
../rtl/kv_ts_if.sv
../rtl/kv_ds_if.sv
../rtl/kv_fl_if.sv
../rtl/kv_ckpt_if.sv
../rtl/kv_map_if.sv
../rtl/kv_commit_if.sv
../rtl/kv_commit_stage.sv
../rtl/kv_ram_mp.sv
../rtl/kv_map_cam.sv
../rtl/kv_rename.sv
../rtl/kv_checkpoint_store.sv
../rtl/kv_free_list.sv
kv_formal_rename.sv
