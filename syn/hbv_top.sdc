# Recovery and removal are left to layout: the reset tree is not buffered before placement, so
# only data pins are timed here.
set_false_path -to [all_registers -async_pins]
