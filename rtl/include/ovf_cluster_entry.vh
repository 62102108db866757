// ----------------------------------------------------------------------------
// ovf_cluster_entry.vh: field offsets of a cluster slot entry
// ----------------------------------------------------------------------------
// Included inside a module body after ovf_params.vh.

localparam integer CE_FIRST         = 0;
localparam integer CE_LAST          = CE_FIRST + RND_W;
localparam integer CE_DMIN          = CE_LAST + RND_W;
localparam integer CE_DMAX          = CE_DMIN + CLU_DELAY_W;
localparam integer CE_SNR           = CE_DMAX + CLU_DELAY_W;
localparam integer CE_RES           = CE_SNR + SN_W;
localparam integer CE_PRND          = CE_RES + RES_W;
localparam integer CE_PKEY          = CE_PRND + RND_W;
localparam integer CE_EST           = CE_PKEY + RND_W;
localparam integer CE_EST_SNR       = CE_EST;
localparam integer CE_EST_TRIAL     = CE_EST_SNR + SN_W;
localparam integer CE_EST_RES       = CE_EST_TRIAL + DM_W;
localparam integer CE_EST_BOX       = CE_EST_RES + RES_W;
localparam integer CE_EST_RND       = CE_EST_BOX + BOX_W;
localparam integer CE_EST_EPOCH     = CE_EST_RND + RND_W;
localparam integer CE_EST_TIME      = CE_EST_EPOCH + EPOCH_W;
localparam integer CE_EST_RLO       = CE_EST_TIME + TIME_W;
localparam integer CE_EST_RHI       = CE_EST_RLO + DM_W;
localparam integer CE_MEMBERS       = CE_EST_RHI + DM_W;
localparam integer CE_GAP           = CE_MEMBERS + CLU_MEMBERS_W;
localparam integer CE_FOLLOW        = CE_GAP + 1;
localparam integer CE_RLO           = CE_FOLLOW + 1;
localparam integer CE_RHI           = CE_RLO + DM_W;
localparam integer CE_TRIAL         = CE_RHI + DM_W;
localparam integer CE_LKEY          = CE_TRIAL + DM_W;
localparam integer CE_WIDE          = CE_LKEY + RND_W;
localparam integer CE_EST_AMP       = CE_WIDE + CLU_BOX_LEN_W;
localparam integer CE_EST_PEAK      = CE_EST_AMP + AMP_W;
localparam integer CE_W             = CE_EST_PEAK + 1;
// peak from CE_SNR to CE_PKEY, estimate point from CE_EST_SNR to CE_EST_RHI
localparam integer CE_PEAK_W        = CE_EST - CE_SNR;
localparam integer CE_EST_W         = CE_MEMBERS - CE_EST;
