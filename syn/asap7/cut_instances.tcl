# PIECE OF A UNIT
# Each cut instance is removed and the nets on its pins become ports of the
# piece, named after the instance. Its clock pin is dropped, because a clock
# leaving through an output port would be timed and buffered as data.
foreach instance [env_var_or_empty OKN_PNR_CUT] {
  select -assert-count 1 $::env(DESIGN_NAME)/$instance
  expose -evert -sep _ $::env(DESIGN_NAME)/$instance
  select -assert-count 1 $::env(DESIGN_NAME)/w:${instance}_clk
  delete $::env(DESIGN_NAME)/w:${instance}_clk
}
