# Reset untimed before placement

# Leave the reset input untimed until placement has buffered its net. Unbuffered, its tens of
# thousands of clear pins fail recovery by far, and the setup repair of the floorplan and the
# timing-driven placer would work on that one net. The clock tree stage times it again.
set_false_path -from [get_ports rst_n]
puts "pnr: reset input untimed until the clock tree stage"
