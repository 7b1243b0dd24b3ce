rtl/ingest/msl_ing_sum.v
rtl/ingest/msl_ing_lane.v
rtl/ingest/msl_ing_gs_sample.v
rtl/ingest/msl_ing_gs.v
rtl/ingest/msl_ingest.v
