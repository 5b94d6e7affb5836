#!/usr/bin/env bash
# =============================================================================
# run.sh : tb_dram self-test list
# =============================================================================
set -u
binary="$1"
results="$2"
seed=7

rules="tRCD tRP tRAS tRC tRRD_L tRRD_S tFAW tCCD_S tCCD_L tCCD_L_WR tWR tRTP tRTW \
tWTR_L tWTR_S tRDRD_dr tWRWR_dr tRDWR_dr tWRRD_dr tRFC1 tRFCsb tRREFD tRREFD_act tRFM RDA WRA RDA_tRAS \
DQ_overlap tRTRS PREA PREsb CA_overlap slot trace column row_range"

# Test name and extra plusargs
tests=()
for rule in $rules; do
  extra=""
  [ "$rule" = row_range ] && extra="+DRAM_ROWS_PER_BANK=32768"
  tests+=("rule_${rule}_ok $extra" "rule_${rule}_bad $extra")
done
tests+=(
  "state_act_open" "state_col_closed" "state_pre_closed" "state_refab_open"
  "state_refsb_open" "state_rfm_open"
  "legal_mix" "legal_random" "data" "data_rdlat3 +PHY_RDLAT=3"
  "wrdata_late" "rddata_en_late" "rddata_en_missing"
  "refresh_ok" "refresh_sb_ok" "refresh_postpone" "refresh_pullin" "refresh_mode"
  "alert_th64" "alert_th128 +DRAM_ALERT_TH=128 +DRAM_RFM_NEEDED=2"
  "alert_end +DRAM_RFM_NEEDED=4 +DRAM_RELEASE=END +DRAM_TRFM_NS=195"
  "alert_late_rfm" "alert_act_window +DRAM_RFM_NEEDED=2"
  "abo_delay +DRAM_ABO_DELAY=3" "reset_keeps_state"
  "alert_rank_ok" "alert_rank_late" "alert_rank_refab" "alert_rank_refab_late"
  "alert_rank_forced" "alert_rank_forced_late" "alert_rank_two_refab"
  "alert_rank_sb" "alert_rank_sb_late" "alert_rank_sb_extra" "alert_rank_both"
)

for entry in "${tests[@]}"; do
  read -r name extra <<< "$entry"
  log="$(dirname "$results")/tb_dram_${name}.log"
  # shellcheck disable=SC2086
  timeout 120 "$binary" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 $extra > "$log" 2>&1
  line=$(grep -E "^(PASS|FAIL) $name( |$)" "$log" | tail -1)
  [ -n "$line" ] || line="FAIL $name no verdict"
  echo "$line" >> "$results"
done
