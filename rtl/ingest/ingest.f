+incdir+rtl/include
-f rtl/common/common.f
rtl/ingest/ovf_ingest_skid.v
rtl/ingest/ovf_ingest_parse.v
rtl/ingest/ovf_ingest_emit.v
rtl/ingest/ovf_ingest.v
