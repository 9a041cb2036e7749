# Ports that drive macro pins with no logic between need one hold buffer each, which can pass the
# repair's default cap of 20% of the unit's cells, so hold is repaired again without that cap. The
# hook runs after the stage has legalized its cells, so the new buffers are placed here.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
