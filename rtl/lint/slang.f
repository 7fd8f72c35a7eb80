# Options of the second lint front end. Each warning that is switched off
# here carries its reason.
# Only a queue whose entries are looked up reads the slot outputs of the
# FIFO, and the other instances leave them open. This front end cannot waive
# one port, so the check is off here. Verilator still reports every other
# missing output (PINMISSING).
-Wno-unconnected-output-port
