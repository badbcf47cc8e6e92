# ASAP7 cell functions for kyupy

from kyupy.techlib import TechLib

# One line a cell, written from the functions of the ASAP7 RVT Liberty files. The
# cells whose functions need more than four inputs are built from several
# primitives; only their pins are fault sites, not the inner nodes.
ASAP7_RVT = TechLib(r"""
TIEHIx1_ASAP7_75t_R output(H) H=__const1__() ;
TIELOx1_ASAP7_75t_R output(L) L=__const0__() ;

HB1xp67_ASAP7_75t_R input(A) output(Y) Y=BUF1(A) ;
BUFx{2,3,4,5,6f,8,10,12,12f,16f,24}_ASAP7_75t_R input(A) output(Y) Y=BUF1(A) ;
INVx{1,2,3,4,5,6,8,11,13}_ASAP7_75t_R input(A) output(Y) Y=INV1(A) ;
INVxp{33,67}_ASAP7_75t_R input(A) output(Y) Y=INV1(A) ;
CKINVDCx{5p33,6p67,8,9p33,10,11,12,14,16,20}_ASAP7_75t_R input(A) output(Y) Y=INV1(A) ;

AND2x{2,4,6}_ASAP7_75t_R input(A,B) output(Y) Y=AND2(A,B) ;
AND3x{1,2,4}_ASAP7_75t_R input(A,B,C) output(Y) Y=AND3(A,B,C) ;
AND4x{1,2}_ASAP7_75t_R input(A,B,C,D) output(Y) Y=AND4(A,B,C,D) ;
AND5x{1,2}_ASAP7_75t_R input(A,B,C,D,E) output(Y) P=AND4(A,B,C,D) Y=AND2(P,E) ;
NAND2x{1,1p5,2}_ASAP7_75t_R input(A,B) output(Y) Y=NAND2(A,B) ;
NAND2xp{33,5,67}_ASAP7_75t_R input(A,B) output(Y) Y=NAND2(A,B) ;
NAND3x{1,2}_ASAP7_75t_R input(A,B,C) output(Y) Y=NAND3(A,B,C) ;
NAND3xp33_ASAP7_75t_R input(A,B,C) output(Y) Y=NAND3(A,B,C) ;
NAND4xp{25,75}_ASAP7_75t_R input(A,B,C,D) output(Y) Y=NAND4(A,B,C,D) ;
NAND5xp2_ASAP7_75t_R input(A,B,C,D,E) output(Y) P=AND4(A,B,C,D) Y=NAND2(P,E) ;
OR2x{2,4,6}_ASAP7_75t_R input(A,B) output(Y) Y=OR2(A,B) ;
OR3x{1,2,4}_ASAP7_75t_R input(A,B,C) output(Y) Y=OR3(A,B,C) ;
OR4x{1,2}_ASAP7_75t_R input(A,B,C,D) output(Y) Y=OR4(A,B,C,D) ;
OR5x{1,2}_ASAP7_75t_R input(A,B,C,D,E) output(Y) P=OR4(A,B,C,D) Y=OR2(P,E) ;
NOR2x{1,1p5,2}_ASAP7_75t_R input(A,B) output(Y) Y=NOR2(A,B) ;
NOR2xp{33,67}_ASAP7_75t_R input(A,B) output(Y) Y=NOR2(A,B) ;
NOR3xp33_ASAP7_75t_R input(A,B,C) output(Y) Y=NOR3(A,B,C) ;
NOR3x{1,2}_ASAP7_75t_R input(A,B,C) output(Y) Y=NOR3(A,B,C) ;
NOR4xp{25,75}_ASAP7_75t_R input(A,B,C,D) output(Y) Y=NOR4(A,B,C,D) ;
NOR5xp2_ASAP7_75t_R input(A,B,C,D,E) output(Y) P=OR4(A,B,C,D) Y=NOR2(P,E) ;
XOR2x{1,2}_ASAP7_75t_R input(A,B) output(Y) Y=XOR2(A,B) ;
XOR2xp5_ASAP7_75t_R input(A,B) output(Y) Y=XOR2(A,B) ;
XNOR2x{1,2}_ASAP7_75t_R input(A,B) output(Y) Y=XNOR2(A,B) ;
XNOR2xp5_ASAP7_75t_R input(A,B) output(Y) Y=XNOR2(A,B) ;

MAJx{2,3}_ASAP7_75t_R input(A,B,C) output(Y) P=AND2(A,B) Q=OR2(A,B) Y=AO21(Q,C,P) ;
MAJIxp5_ASAP7_75t_R input(A,B,C) output(Y) P=AND2(A,B) Q=OR2(A,B) Y=AOI21(Q,C,P) ;
FAx1_ASAP7_75t_R input(A,B,CI) output(CON,SN) P=AND2(A,B) Q=OR2(A,B) CON=AOI21(Q,CI,P) X=XOR2(A,B) SN=XNOR2(X,CI) ;

AO21x{1,2}_ASAP7_75t_R input(A1,A2,B) output(Y) Y=AO21(A1,A2,B) ;
AO22x{1,2}_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=AO22(A1,A2,B1,B2) ;
AO221x{1,2}_ASAP7_75t_R input(A1,A2,B1,B2,C) output(Y) P=AO22(A1,A2,B1,B2) Y=OR2(P,C) ;
AO32x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2) output(Y) P=AND3(A1,A2,A3) Y=AO21(B1,B2,P) ;
AO33x2_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3) output(Y) P=AND3(A1,A2,A3) Q=AND3(B1,B2,B3) Y=OR2(P,Q) ;
AO331x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C) output(Y) P=AND3(A1,A2,A3) Q=AND3(B1,B2,B3) Y=OR3(P,Q,C) ;
AO332x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2) output(Y) P=AND3(A1,A2,A3) Q=AND3(B1,B2,B3) R=AND2(C1,C2) Y=OR3(P,Q,R) ;
A2O1A1Ixp33_ASAP7_75t_R input(A1,A2,B,C) output(Y) P=AO21(A1,A2,B) Y=NAND2(P,C) ;
A2O1A1O1Ixp25_ASAP7_75t_R input(A1,A2,B,C,D) output(Y) P=AO21(A1,A2,B) Q=AND2(P,C) Y=NOR2(Q,D) ;
AOI211xp5_ASAP7_75t_R input(A1,A2,B,C) output(Y) Y=AOI211(A1,A2,B,C) ;
AOI21xp{33,5}_ASAP7_75t_R input(A1,A2,B) output(Y) Y=AOI21(A1,A2,B) ;
AOI21x1_ASAP7_75t_R input(A1,A2,B) output(Y) Y=AOI21(A1,A2,B) ;
AOI22xp{33,5}_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=AOI22(A1,A2,B1,B2) ;
AOI22x1_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=AOI22(A1,A2,B1,B2) ;
AOI221xp5_ASAP7_75t_R input(A1,A2,B1,B2,C) output(Y) P=AO22(A1,A2,B1,B2) Y=NOR2(P,C) ;
AOI222xp33_ASAP7_75t_R input(A1,A2,B1,B2,C1,C2) output(Y) P=AO22(A1,A2,B1,B2) Y=AOI21(C1,C2,P) ;
AOI311xp33_ASAP7_75t_R input(A1,A2,A3,B,C) output(Y) P=AND3(A1,A2,A3) Y=NOR3(P,B,C) ;
AOI31xp{33,67}_ASAP7_75t_R input(A1,A2,A3,B) output(Y) P=AND3(A1,A2,A3) Y=NOR2(P,B) ;
AOI321xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,C) output(Y) P=AND3(A1,A2,A3) Y=AOI211(B1,B2,P,C) ;
AOI322xp5_ASAP7_75t_R input(A1,A2,A3,B1,B2,C1,C2) output(Y) P=AND3(A1,A2,A3) Q=AO21(B1,B2,P) Y=AOI21(C1,C2,Q) ;
AOI32xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2) output(Y) P=AND3(A1,A2,A3) Y=AOI21(B1,B2,P) ;
AOI331xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1) output(Y) P=AND3(A1,A2,A3) Q=AND3(B1,B2,B3) Y=NOR3(P,Q,C1) ;
AOI33xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3) output(Y) P=AND3(A1,A2,A3) Q=AND3(B1,B2,B3) Y=NOR2(P,Q) ;
O2A1O1Ixp{33,5}_ASAP7_75t_R input(A1,A2,B,C) output(Y) P=OA21(A1,A2,B) Y=NOR2(P,C) ;
OA211x2_ASAP7_75t_R input(A1,A2,B,C) output(Y) Y=OA211(A1,A2,B,C) ;
OA21x2_ASAP7_75t_R input(A1,A2,B) output(Y) Y=OA21(A1,A2,B) ;
OA22x2_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=OA22(A1,A2,B1,B2) ;
OA33x2_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3) output(Y) P=OR3(A1,A2,A3) Q=OR3(B1,B2,B3) Y=AND2(P,Q) ;
OA332x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2) output(Y) P=OR3(A1,A2,A3) Q=OR3(B1,B2,B3) R=OR2(C1,C2) Y=AND3(P,Q,R) ;
OAI211xp5_ASAP7_75t_R input(A1,A2,B,C) output(Y) Y=OAI211(A1,A2,B,C) ;
OAI21xp{33,5}_ASAP7_75t_R input(A1,A2,B) output(Y) Y=OAI21(A1,A2,B) ;
OAI21x1_ASAP7_75t_R input(A1,A2,B) output(Y) Y=OAI21(A1,A2,B) ;
OAI22xp{33,5}_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=OAI22(A1,A2,B1,B2) ;
OAI22x1_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=OAI22(A1,A2,B1,B2) ;
OAI221xp5_ASAP7_75t_R input(A1,A2,B1,B2,C) output(Y) P=OA22(A1,A2,B1,B2) Y=NAND2(P,C) ;
OAI311xp33_ASAP7_75t_R input(A1,A2,A3,B1,C1) output(Y) P=OR3(A1,A2,A3) Y=NAND3(P,B1,C1) ;
OAI31xp{33,67}_ASAP7_75t_R input(A1,A2,A3,B) output(Y) P=OR3(A1,A2,A3) Y=NAND2(P,B) ;
OAI321xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,C) output(Y) P=OR3(A1,A2,A3) Y=OAI211(B1,B2,P,C) ;
OAI322xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,C1,C2) output(Y) P=OR3(A1,A2,A3) Q=OA21(B1,B2,P) Y=OAI21(C1,C2,Q) ;
OAI32xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2) output(Y) P=OR3(A1,A2,A3) Y=OAI21(B1,B2,P) ;
OAI331xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1) output(Y) P=OR3(A1,A2,A3) Q=OR3(B1,B2,B3) Y=NAND3(P,Q,C1) ;
OAI332xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2) output(Y) P=OR3(A1,A2,A3) Q=OR3(B1,B2,B3) R=OR2(C1,C2) Y=NAND3(P,Q,R) ;
OAI33xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3) output(Y) P=OR3(A1,A2,A3) Q=OR3(B1,B2,B3) Y=NAND2(P,Q) ;

AO211x2_ASAP7_75t_R input(A1,A2,B,C) output(Y) Y=AO211(A1,A2,B,C) ;
AO222x2_ASAP7_75t_R input(A1,A2,B1,B2,C1,C2) output(Y) P=AO22(A1,A2,B1,B2) Y=AO21(C1,C2,P) ;
AO31x2_ASAP7_75t_R input(A1,A2,A3,B) output(Y) P=AND3(A1,A2,A3) Y=OR2(P,B) ;
AO322x2_ASAP7_75t_R input(A1,A2,A3,B1,B2,C1,C2) output(Y) P=AND3(A1,A2,A3) Q=AO21(B1,B2,P) Y=AO21(C1,C2,Q) ;
AO333x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2,C3) output(Y) P=AND3(A1,A2,A3) Q=AND3(B1,B2,B3) R=AND3(C1,C2,C3) Y=OR3(P,Q,R) ;
AOI211x1_ASAP7_75t_R input(A1,A2,B,C) output(Y) Y=AOI211(A1,A2,B,C) ;
AOI221x1_ASAP7_75t_R input(A1,A2,B1,B2,C) output(Y) P=AO22(A1,A2,B1,B2) Y=NOR2(P,C) ;
AOI332xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2) output(Y) P=AND3(A1,A2,A3) Q=AND3(B1,B2,B3) R=AND2(C1,C2) Y=NOR3(P,Q,R) ;
AOI333xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2,C3) output(Y) P=AND3(A1,A2,A3) Q=AND3(B1,B2,B3) R=AND3(C1,C2,C3) Y=NOR3(P,Q,R) ;
OA222x2_ASAP7_75t_R input(A1,A2,B1,B2,C1,C2) output(Y) P=OA22(A1,A2,B1,B2) Y=OA21(C1,C2,P) ;
OA31x2_ASAP7_75t_R input(A1,A2,A3,B1) output(Y) P=OR3(A1,A2,A3) Y=AND2(P,B1) ;
OA331x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1) output(Y) P=OR3(A1,A2,A3) Q=OR3(B1,B2,B3) Y=AND3(P,Q,C1) ;
OA333x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2,C3) output(Y) P=OR3(A1,A2,A3) Q=OR3(B1,B2,B3) R=OR3(C1,C2,C3) Y=AND3(P,Q,R) ;
OAI222xp33_ASAP7_75t_R input(A1,A2,B1,B2,C1,C2) output(Y) P=OA22(A1,A2,B1,B2) Y=OAI21(C1,C2,P) ;
OAI333xp33_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2,C3) output(Y) P=OR3(A1,A2,A3) Q=OR3(B1,B2,B3) R=OR3(C1,C2,C3) Y=NAND3(P,Q,R) ;

DFFHQNx{1,2,3}_ASAP7_75t_R input(CLK,D) output(QN) Q=DFF(D,CLK) QN=INV1(Q) ;
""")
