dv/macros/fakeram7_128x64.v
