--top-module mgo_finetime_corr
-y rtl
rtl/mgo_pkg.sv
rtl/mgo_finetime_corr.sv
-CFLAGS -std=c++20
