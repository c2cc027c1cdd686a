[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 9
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D KV_CFG_FORMAL --top kv_formal_rename kv_pkg.sv kv_cfg_if.sv kv_flush_if.sv kv_ts_if.sv kv_ds_if.sv kv_fl_if.sv kv_ckpt_if.sv kv_map_if.sv kv_commit_if.sv kv_ram_mp.sv kv_map_cam.sv kv_rename.sv kv_checkpoint_store.sv kv_free_list.sv kv_formal_rename.sv
prep -top kv_formal_rename
reach: chformal -assert -remove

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
../rtl/kv_ram_mp.sv
../rtl/kv_map_cam.sv
../rtl/kv_rename.sv
../rtl/kv_checkpoint_store.sv
../rtl/kv_free_list.sv
kv_formal_rename.sv
