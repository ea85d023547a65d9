# Figures of a synthesis timing report; a missing or unparsed one fails, and so does a worst
# slack below min_slack_ps when that variable is given

/^cells /                { figure["synth_cells"] = $2 }
/^area /                 { figure["synth_area_um2"] = $2 }
/^worst slack /          { figure["synth_wns_ps"] = $3 }
/^total negative slack / { figure["synth_tns_ps"] = $4 }
/^macros /               { figure["synth_macros"] = $2 }

END {
  count = split("synth_wns_ps synth_tns_ps synth_area_um2 synth_cells synth_macros", names, " ")
  for (i = 1; i <= count; i++) {
    value = figure[names[i]]
    if (value !~ /^-?[0-9]+(\.[0-9]+)?$/) {
      print "synthesis report " FILENAME ": no figure " names[i]
      failed = 1
      continue
    }
    printf "FIGURE %s %s\n", names[i], value
  }
  if (min_slack_ps != "" && figure["synth_wns_ps"] ~ /^-?[0-9]/ && figure["synth_wns_ps"] + 0 < min_slack_ps + 0) {
    print "synthesis report " FILENAME ": worst slack " figure["synth_wns_ps"] " ps, below " min_slack_ps " ps"
    failed = 1
  }
  exit failed
}
