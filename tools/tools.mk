# Vendor tool commands, kept here so the rest of the flow names no tool
# needs: gatesyn poppy
ELAB := tools/elab
SIM4 := tools/sim4
SYNTH := tools/synth
LAYOUT := tools/layout
EQUIV := tools/equiv
