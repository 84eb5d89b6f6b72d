# Slack per corner

# Record setup at the slow corner and hold at the fast corner as metrics of the
# current stage, because the flow's own timing metrics take the worst of both corners.
foreach {mgo_corner mgo_check mgo_kind} {slow max setup fast min hold} {
  set mgo_scene [sta::find_scene $mgo_corner]
  set mgo_ws [sta::time_sta_ui [sta::worst_slack_scene $mgo_scene $mgo_check]]
  set mgo_tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $mgo_scene $mgo_check]]
  utl::metric_float "timing__${mgo_kind}__ws__corner:$mgo_corner" $mgo_ws
  utl::metric_float "timing__${mgo_kind}__tns__corner:$mgo_corner" $mgo_tns
  puts [format "%s slack at the %s corner: worst %.3f ns, total negative %.3f ns" \
    $mgo_kind $mgo_corner $mgo_ws $mgo_tns]
}
