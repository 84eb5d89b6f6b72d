--top-module mgo_ofdmrx
-f rtl/mgo_ofdmrx.f
-f rtl/mgo_chk.f
-Wno-fatal
-CFLAGS -O1
-CFLAGS -std=c++20
--x-initial-edge
