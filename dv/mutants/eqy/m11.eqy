[gold]
read_verilog -sv -DOB_CFG_PNR -I gold gold/ob_daisy.v gold/ob_cam_bank.v gold/ob_cam.v
prep -top ob_cam

[gate]
read_verilog -sv -DOB_CFG_PNR -I rtl rtl/ob_daisy.v rtl/ob_cam_bank.v rtl/ob_cam.v
prep -top ob_cam

[strategy sat]
use sat
depth 5
