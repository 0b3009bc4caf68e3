[gold]
read_verilog -Igold gold/ipr_fft_cmul.v
prep -top ipr_fft_cmul

[gate]
read_verilog -Igate gate/ipr_fft_cmul.v
prep -top ipr_fft_cmul

[strategy sat]
use sat
depth 5
