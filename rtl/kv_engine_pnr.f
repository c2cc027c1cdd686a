+define+KV_CFG_PNR
-F kv_engine.f
