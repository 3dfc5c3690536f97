# behavioural models of the platform memory macros
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeregfile_64x64.sv
